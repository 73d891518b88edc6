// Voltage ring writer

module cor_ring_writer
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_req_valid,
    // The frame flags travel with the stream only
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_req_beat_t i_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration, the size is checked by the memory manager
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_window_t i_ring_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SEG_LOG2_W-1:0] i_seg_log2,
    input logic [SEG_CNT_W-1:0] i_nseg,
    input logic i_enable,
    input logic i_fault,
    input logic i_dump_idle,

    // Status
    output logic o_running,
    output logic o_accepting,
    output logic [SEG_W-1:0] o_segment,
    output logic [SLOT_SEQ_W-1:0] o_slot,
    output logic o_ring_drop_event,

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
    output logic o_fault,

    // Segment table sequencer
    output logic o_seq_clear,
    input logic i_seq_clearing,
    output logic o_seq_valid,
    input logic i_seq_ready,
    output cor_seg_req_t o_seq_req,
    input logic i_seq_done,
    input logic i_seq_ok,
    input logic [MAX_SEGMENTS-1:0] i_pinned,

    // Finished slots, for the slot table and the pin walk
    output logic o_close_valid,
    output logic [SLOT_SEQ_W-1:0] o_close_slot,
    output cor_slot_info_t o_close_info,
    output logic [SLOT_SEQ_W-1:0] o_closed_slots
);

  localparam int BEATS_PER_WORD = AXI_DATA_W / CHAN_TDATA_W;
  localparam int BURST_REQ_BEATS = RING_BURST_BEATS * BEATS_PER_WORD;
  localparam int BURST_BEAT_W = $clog2(BURST_REQ_BEATS);
  localparam int BURST_BYTES = RING_BURST_BEATS * BEAT_BYTES;
  localparam int BUF_BURSTS = 4;

  localparam int OUT_W = $clog2(MAX_WRITES + 1);

  typedef enum logic [1:0] {
    RING_IDLE,
    RING_CLEAR,
    RING_ARMED,
    RING_RUN
  } ring_state_e;

  ring_state_e state_r;
  logic fault_r;
  logic fault_set;
  logic stop_held_r;
  logic disabled_r;
  logic quiet_r;
  logic stop_request;
  logic stop_now;
  logic clear_now;
  logic [OUT_W-1:0] outstanding_r;

  // Beat position and frame state
  logic [BURST_BEAT_W-1:0] beat_r;
  logic in_frame_r;
  logic burst_keep_r;
  logic frame_cut_r;
  logic take;
  logic start_now;
  logic burst_start;
  logic room;
  logic sof_switch;
  logic mid_switch;
  logic switch_now;
  logic missing;
  logic admit;
  logic keep;
  logic cut_now;
  logic drop_now;
  logic commit_sof;
  logic commit_pending;
  logic move;
  logic moving;

  // Current slot, and the frame start to rewind to
  logic [SEG_W-1:0] cur_seg_r;
  logic [SLOT_SEQ_W-1:0] slot_r;
  logic [SEG_BYTES_W-1:0] offset_r;
  logic [SEG_BYTES_W-1:0] offset_base;
  logic [SEG_BYTES_W-1:0] seg_bytes;
  logic [AXI_ADDR_W-1:0] burst_addr_r;
  logic [AXI_ADDR_W-1:0] burst_addr_next;
  logic [SEG_BYTES_W-1:0] offset_next;
  logic [AXI_ADDR_W-1:0] addr_now;
  logic [EPOCH_W-1:0] slot_epoch_r;
  logic slot_first_valid_r;
  logic [FRAME_W-1:0] slot_first_frame_r;
  logic [SEG_BYTES_W-1:0] slot_first_offset_r;
  logic slot_dropped_r;
  logic pending_r;
  logic [AXI_ADDR_W-1:0] frame_addr_r;
  logic [SEG_BYTES_W-1:0] frame_offset_r;
  logic saved_first_valid_r;

  // Frames at the slot's ends
  logic slot_cont_r;
  logic [FRAME_W-1:0] slot_cont_frame_r;
  logic [FRAME_W-1:0] last_kept_frame_r;
  logic [SLOT_SEQ_W-1:0] closed_slots_r;

  // Reservation of the next segment
  logic res_kick;
  logic res_idle;
  logic res_valid;
  logic [SEG_W-1:0] res_seg;
  logic [AXI_ADDR_W-1:0] res_addr;
  logic [AXI_ADDR_W-1:0] res_addr_next;
  logic [SLOT_SEQ_W-1:0] res_seq;
  logic res_op_valid;
  logic [SEG_W-1:0] res_op_segment;
  logic res_fail;

  // Segment table port
  logic close_pending_r;
  cor_seg_req_t close_req_r;
  logic close_now;
  cor_seg_req_t close_req;
  logic seq_valid;
  logic seq_ready;
  cor_seg_req_t seq_req;
  logic close_take;

  // Burst buffer
  logic buffer_busy;
  logic req_take;

  assign seg_bytes = SEG_BYTES_W'(1) << i_seg_log2;
  assign stop_request = !i_enable || fault_r || stop_held_r;
  assign seq_ready = i_seq_ready;

  // Decide what happens to this beat
  assign start_now = (state_r == RING_ARMED) && i_req_valid && i_req.sof && res_valid &&
      !stop_request;
  assign take = start_now || ((state_r == RING_RUN) && i_req_valid && !(stop_request && i_req.sof));
  assign burst_start = beat_r == '0;

  // Move at a mode change or a full segment, tentatively when inside a frame
  assign sof_switch = (state_r == RING_RUN) && burst_start && i_req.sof &&
      (((i_req.epoch != slot_epoch_r) && (offset_r != '0)) || (offset_r == seg_bytes));
  assign mid_switch = (state_r == RING_RUN) && burst_start && !i_req.sof && !frame_cut_r &&
      (offset_r == seg_bytes);
  assign switch_now = take && (start_now || sof_switch || mid_switch);
  assign missing = switch_now && !res_valid;
  assign admit = burst_start && room && (i_req.sof || !frame_cut_r) && !missing;
  assign keep = burst_start ? admit : burst_keep_r;
  assign commit_sof = take && res_valid && (start_now || sof_switch);
  assign commit_pending = take && i_req.eof && pending_r;
  assign move = commit_sof || commit_pending;
  assign moving = switch_now && res_valid;
  assign addr_now = moving ? res_addr : burst_addr_r;
  assign offset_base = moving ? '0 : offset_r;

  // Form both successors from registers, so that the carry chains run beside
  // the move decision and not behind it
  assign burst_addr_next = moving ? res_addr_next : burst_addr_r + AXI_ADDR_W'(BURST_BYTES);
  assign offset_next = moving ? SEG_BYTES_W'(BURST_BYTES) : offset_r + SEG_BYTES_W'(BURST_BYTES);

  // A frame that loses a burst is dropped whole and the position rewinds to its start
  assign cut_now = take && burst_start && !i_req.sof && !frame_cut_r && !admit;
  assign drop_now = take && burst_start && !admit && (i_req.sof || !frame_cut_r);

  // Run, clear, arm and stop the writer
  assign clear_now = (state_r == RING_IDLE) && i_enable && !fault_r && quiet_r && res_idle &&
      !close_pending_r && !i_seq_clearing && i_dump_idle;
  assign stop_now = (state_r == RING_RUN) && stop_request && !in_frame_r && !take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= RING_IDLE;
    end else begin
      unique case (state_r)
        RING_IDLE: begin
          if (clear_now) begin
            state_r <= RING_CLEAR;
          end
        end
        RING_CLEAR: begin
          if (!i_seq_clearing) begin
            state_r <= stop_request ? RING_IDLE : RING_ARMED;
          end
        end
        RING_ARMED: begin
          if (stop_request) begin
            state_r <= RING_IDLE;
          end else if (start_now) begin
            state_r <= RING_RUN;
          end
        end
        default: begin
          if (stop_now) begin
            state_r <= RING_IDLE;
          end
        end
      endcase
    end
  end

  // Hold a stop until the writer is idle, so that an enable written again
  // meanwhile waits for the stop to complete and then clears the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_held_r <= 1'b0;
    end else if (state_r == RING_IDLE) begin
      stop_held_r <= 1'b0;
    end else if (!i_enable || fault_r) begin
      stop_held_r <= 1'b1;
    end
  end

  // Latch faults until the ring is disabled. A move that finds its reservation still in
  // progress drops the frame instead, which needs two moves within about ten clocks.
  assign fault_set = (i_wr_resp_valid && i_wr_resp_err) || i_wr_req_fault || res_fail || i_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_r <= 1'b0;
    end else if (fault_set) begin
      fault_r <= 1'b1;
    end else if (state_r == RING_IDLE && (!i_enable || disabled_r)) begin
      fault_r <= 1'b0;
    end
  end

  // Remember a disable after the last fault, so that the fault clears when the
  // writer is idle even if the ring was enabled again before that
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disabled_r <= 1'b0;
    end else if (!i_enable) begin
      disabled_r <= 1'b1;
    end else if (fault_set || (state_r == RING_IDLE)) begin
      disabled_r <= 1'b0;
    end
  end

  // Count bursts in flight for the running status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(req_take) - OUT_W'(i_wr_resp_valid || i_wr_req_fault);
    end
  end

  // Register the empty buffer and answered writes of the idle writer for the clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_r <= 1'b0;
    end else begin
      quiet_r <= (state_r == RING_IDLE) && !buffer_busy && (outstanding_r == '0);
    end
  end

  // Track the burst and frame position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_r <= '0;
      in_frame_r <= 1'b0;
      burst_keep_r <= 1'b0;
      frame_cut_r <= 1'b0;
      o_ring_drop_event <= 1'b0;
    end else begin
      o_ring_drop_event <= drop_now;
      if (take) begin
        beat_r <= beat_r + 1'b1;
        if (i_req.sof) begin
          in_frame_r <= !i_req.eof;
        end else if (i_req.eof) begin
          in_frame_r <= 1'b0;
        end
        if (burst_start) begin
          burst_keep_r <= admit;
          frame_cut_r  <= !admit;
        end
      end
    end
  end

  // Advance, move or rewind the write position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_r <= '0;
      burst_addr_r <= '0;
      pending_r <= 1'b0;
    end else if (take && burst_start) begin
      if (admit) begin
        burst_addr_r <= burst_addr_next;
        offset_r <= offset_next;
        if (mid_switch) begin
          pending_r <= 1'b1;
        end
      end else if (cut_now) begin
        burst_addr_r <= frame_addr_r;
        offset_r <= frame_offset_r;
        pending_r <= 1'b0;
      end else if (commit_sof) begin
        burst_addr_r <= res_addr;
        offset_r <= '0;
      end
    end else if (commit_pending) begin
      pending_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && i_req.sof) begin
      frame_addr_r <= addr_now;
      frame_offset_r <= offset_base;
      saved_first_valid_r <= commit_sof ? 1'b0 : slot_first_valid_r;
    end
  end

  // Keep the slot fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_seg_r <= '0;
      slot_r <= '0;
      slot_epoch_r <= '0;
      slot_first_valid_r <= 1'b0;
      slot_first_frame_r <= '0;
      slot_first_offset_r <= '0;
      slot_dropped_r <= 1'b0;
    end else if (commit_sof) begin
      cur_seg_r <= res_seg;
      slot_r <= res_seq;
      slot_epoch_r <= i_req.epoch;
      slot_first_valid_r <= admit;
      slot_first_frame_r <= i_req.frame;
      slot_first_offset_r <= '0;
      slot_dropped_r <= !admit;
    end else if (commit_pending) begin
      cur_seg_r <= res_seg;
      slot_r <= res_seq;
      slot_first_valid_r <= 1'b0;
      slot_dropped_r <= 1'b0;
    end else if (take && burst_start) begin
      // An empty slot takes the epoch of its first frame, after a dropped one too
      if (i_req.sof && admit && (offset_r == '0)) begin
        slot_epoch_r <= i_req.epoch;
      end
      if (i_req.sof && admit && !slot_first_valid_r) begin
        slot_first_valid_r  <= 1'b1;
        slot_first_frame_r  <= i_req.frame;
        slot_first_offset_r <= offset_r;
      end
      if (cut_now) begin
        slot_first_valid_r <= saved_first_valid_r;
      end
      if (drop_now) begin
        slot_dropped_r <= 1'b1;
      end
    end
  end

  // Keep the frame that continues into the slot and the last whole frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_cont_r <= 1'b0;
      slot_cont_frame_r <= '0;
      last_kept_frame_r <= '0;
    end else begin
      if (commit_sof) begin
        slot_cont_r <= 1'b0;
      end else if (commit_pending) begin
        slot_cont_r <= 1'b1;
        slot_cont_frame_r <= i_req.frame;
      end
      if (take && i_req.eof && !frame_cut_r) begin
        last_kept_frame_r <= i_req.frame;
      end
    end
  end

  assign req_take = o_wr_req_valid && i_wr_req_ready;
  assign o_running = (state_r != RING_IDLE) || buffer_busy || (outstanding_r != '0) ||
      !i_dump_idle || (i_enable && (!fault_r || disabled_r));
  assign o_accepting = ((state_r == RING_ARMED) || (state_r == RING_RUN)) && !stop_request;
  assign o_segment = cur_seg_r;
  assign o_slot = slot_r;

  // Close the slot on a move or when the writer stops
  assign close_now = (commit_sof && !start_now) || commit_pending || (stop_now && (offset_r != '0));

  always_comb begin
    logic [SEG_BYTES_W-1:0] valid_bytes;
    valid_bytes = commit_pending ? seg_bytes : offset_r;
    close_req = '0;
    close_req.op = SEG_OP_CLOSE;
    close_req.segment = cur_seg_r;
    close_req.entry.seq = slot_r;
    close_req.entry.head_frame = slot_cont_r ? slot_cont_frame_r : slot_first_frame_r;
    close_req.entry.tail_frame = commit_pending ? i_req.frame : last_kept_frame_r;
    close_req.entry.tail_done = !commit_pending;
    close_req.entry.first_frame = slot_first_valid_r ? slot_first_frame_r : '0;
    close_req.entry.frame_offset = slot_first_valid_r ? slot_first_offset_r : valid_bytes;
    close_req.entry.valid_bytes = valid_bytes;
    close_req.entry.epoch = slot_epoch_r;
    close_req.entry.written = 1'b1;
    close_req.entry.dropped = slot_dropped_r;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_pending_r <= 1'b0;
    end else if (close_now) begin
      close_pending_r <= 1'b1;
    end else if (seq_ready && close_pending_r) begin
      close_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      close_req_r <= close_req;
    end
  end

  // Reserve the next segment one slot ahead
  assign res_kick = ((state_r == RING_CLEAR) && !i_seq_clearing && !stop_request) || move;

  cor_ring_reserve u_reserve (
      .clk(clk),
      .rst_n(rst_n),
      .i_kick(res_kick),
      .i_move(move),
      .i_ring_base(i_ring_window.base),
      .i_seg_log2(i_seg_log2),
      .i_nseg(i_nseg),
      .i_pinned(i_pinned),
      .i_close_pending(close_pending_r),
      .i_seq_ready(i_seq_ready),
      .i_seq_done(i_seq_done),
      .i_seq_ok(i_seq_ok),
      .o_op_valid(res_op_valid),
      .o_op_segment(res_op_segment),
      .o_idle(res_idle),
      .o_valid(res_valid),
      .o_segment(res_seg),
      .o_seq(res_seq),
      .o_addr(res_addr),
      .o_addr_next(res_addr_next),
      .o_fail(res_fail)
  );

  // Segment table, closes first
  assign seq_valid = close_pending_r || res_op_valid;

  always_comb begin
    seq_req = close_req_r;
    if (!close_pending_r) begin
      seq_req = '0;
      seq_req.op = SEG_OP_RESERVE;
      seq_req.segment = res_op_segment;
      seq_req.entry.seq = res_seq;
    end
  end

  assign o_seq_clear = clear_now;
  assign o_seq_valid = seq_valid;
  assign o_seq_req   = seq_req;

  // Count finished slots as the table takes their closes
  assign close_take  = close_pending_r && seq_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_slots_r <= '0;
    end else if (clear_now) begin
      closed_slots_r <= '0;
    end else if (close_take) begin
      closed_slots_r <= closed_slots_r + 1'b1;
    end
  end

  assign o_close_valid = close_take;
  assign o_close_slot = close_req_r.entry.seq;
  assign o_close_info.segment = close_req_r.segment;
  assign o_close_info.head_frame = close_req_r.entry.head_frame;
  assign o_close_info.tail_frame = close_req_r.entry.tail_frame;
  assign o_close_info.tail_done = close_req_r.entry.tail_done;

  // Count slots whose bursts have all been answered
  cor_ring_landing u_landing (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(clear_now),
      .i_admit(take && admit),
      .i_answer(i_wr_resp_valid || i_wr_req_fault),
      .i_close(close_take),
      .o_finished_slots(o_closed_slots)
  );

  // Buffer admitted bursts for the memory manager
  cor_ring_buffer #(
      .BUF_BURSTS(BUF_BURSTS)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .i_beat_valid(take && keep),
      .i_beat_index(beat_r),
      .i_beat_data(i_req.data),
      .i_burst_start(take && admit),
      .i_burst_addr(addr_now),
      .o_room(room),
      .o_busy(buffer_busy),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req(o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data(o_wr_data)
  );

  assign o_fault = fault_r;

`ifndef SYNTHESIS
  // Frames and segments fall on burst boundaries
  a_sof_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) take && i_req.sof |-> burst_start);
  a_offset_bound :
  assert property (@(posedge clk) disable iff (!rst_n) offset_r <= seg_bytes);

  // A close is never overwritten before the table takes it
  a_close_taken :
  assert property (@(posedge clk) disable iff (!rst_n) close_now |-> !close_pending_r || seq_ready);

  // The writer never writes a pinned segment
  a_write_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && admit |-> !i_pinned[(switch_now || pending_r) ? res_seg : cur_seg_r]);

  // Every byte of a slot stays unpinned until the slot is closed
  a_current_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == RING_RUN) |-> !i_pinned[cur_seg_r]);
  a_pending_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) pending_r |-> !i_pinned[res_seg]);

  // The table sees one reservation at a time, and the writer moves only to it
  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid && !close_pending_r |-> !res_valid);
  a_move_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> res_valid);

  // Closes are taken in slot order
  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n) close_take |-> o_close_slot == closed_slots_r);

  // A stop holds until the writer is idle
  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (state_r != RING_IDLE) && stop_request |=> (state_r == RING_IDLE) || stop_request);

  // The table is cleared and slot 0 starts only with the buffer empty and every write answered
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_now |-> !buffer_busy && (outstanding_r == '0));
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now |-> !buffer_busy && (outstanding_r == '0));

  // Every burst lies inside the ring
  a_burst_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && admit |-> (addr_now >= i_ring_window.base) && ({1'b0, addr_now} + (AXI_ADDR_W + 1)'(BURST_BYTES) <=
      {1'b0, i_ring_window.base} + ((AXI_ADDR_W + 1)'(i_nseg) << i_seg_log2)));
`endif

endmodule
