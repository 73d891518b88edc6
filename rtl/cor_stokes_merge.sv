// Stokes beat merge, room test and output stream

module cor_stokes_merge
  import cor_pkg::*;
  import cor_stokes_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Formed beats of each context
    input logic [NUM_INST-1:0] i_beat_valid,
    input cor_stokes_beat_t i_beat[NUM_INST],

    // Closes of cut packets of each context
    input logic [NUM_INST-1:0] i_close,
    input cor_stokes_close_t i_close_flags[NUM_INST],

    // Stokes output stream
    output logic o_stokes_tvalid,
    input logic i_stokes_tready,
    output logic [STOKES_TDATA_W-1:0] o_stokes_tdata,
    output logic o_stokes_tlast,
    output logic [STOKES_TID_W-1:0] o_stokes_tid,
    output logic [STOKES_TUSER_W-1:0] o_stokes_tuser,

    // Counter events
    output logic [NUM_INST-1:0] o_trunc_event,
    output logic [NUM_INST-1:0] o_drop_event
);

  // Packet state of an instance at the merge
  typedef enum logic [1:0] {
    PACKET_IDLE = 2'd0,
    PACKET_SEND = 2'd1,
    PACKET_TRUNCATE = 2'd2,
    PACKET_DROP = 2'd3
  } packet_state_e;

  cor_stokes_beat_t buffer_r[NUM_INST][MERGE_BEATS];
  logic [MERGE_COUNT_W-1:0] buffer_count_r[NUM_INST];
  logic [MERGE_COUNT_W-1:0] buffer_count_nxt[NUM_INST];
  logic [MERGE_SLOT_W-1:0] buffer_head_r[NUM_INST];
  logic [MERGE_SLOT_W-1:0] buffer_tail_r[NUM_INST];
  logic [NUM_INST-1:0] close_pending_r;
  logic [NUM_INST-1:0] close_pending_nxt;
  cor_stokes_close_t close_flags_r[NUM_INST];
  cor_stokes_beat_t close_beat[NUM_INST];
  logic [NUM_INST-1:0] beat_taken;
  logic [NUM_INST-1:0] request;
  logic [NUM_INST-1:0] request_nxt;
  logic [MERGE_SLOT_W-1:0] head_nxt[NUM_INST];
  logic [INST_W-1:0] last_inst_r;
  logic [INST_W-1:0] last_inst_nxt;
  logic [NUM_INST-1:0] grant_r;
  logic [NUM_INST-1:0] grant_nxt;
  logic [INST_W-1:0] grant_inst_r;
  logic [INST_W-1:0] grant_inst_nxt;
  logic [NUM_INST-1:0][MERGE_BEATS-1:0] select_r;
  logic [NUM_INST-1:0][MERGE_BEATS-1:0] select_nxt;
  logic [NUM_INST-1:0] close_select_r;
  logic [NUM_INST-1:0] close_select_nxt;
  logic move;
  cor_stokes_beat_t moved;

  packet_state_e state_r[NUM_INST];
  packet_state_e state_nxt;
  logic [RESERVED_W-1:0] reserved_r[NUM_INST];
  logic general_room;
  logic reserved_free;
  logic push;
  logic push_first;
  logic push_last;
  logic drop_start;
  logic close_truncated;
  cor_stokes_word_t push_word;

  logic fifo_valid;
  logic pop;
  cor_stokes_word_t head_word;
  logic [FIFO_LEVEL_W-1:0] level;
  logic [STOKES_WORD_W-1:0] head_bits;

  // Keep formed beats in four-beat buffers
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_buffer
    assign beat_taken[inst] = grant_r[inst] && !close_select_r[inst];
    assign request[inst] = (buffer_count_r[inst] != '0) || close_pending_r[inst];
    assign buffer_count_nxt[inst] = buffer_count_r[inst] + MERGE_COUNT_W'(i_beat_valid[inst]) -
        MERGE_COUNT_W'(beat_taken[inst]);
    assign request_nxt[inst] = (buffer_count_nxt[inst] != '0) || close_pending_nxt[inst];
    assign head_nxt[inst] = beat_taken[inst] ? merge_slot_step(
        buffer_head_r[inst]
    ) : buffer_head_r[inst];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buffer_count_r[inst] <= '0;
        buffer_head_r[inst]  <= '0;
        buffer_tail_r[inst]  <= '0;
      end else begin
        buffer_count_r[inst] <= buffer_count_nxt[inst];
        buffer_head_r[inst]  <= head_nxt[inst];
        if (i_beat_valid[inst]) begin
          buffer_tail_r[inst] <= merge_slot_step(buffer_tail_r[inst]);
        end
      end
    end

    // With the buffer full and its head taken, the tail is the head's slot
    always_ff @(posedge clk) begin
      if (i_beat_valid[inst]) begin
        buffer_r[inst][buffer_tail_r[inst]] <= i_beat[inst];
      end
    end

    // Hold a close until the beats ahead of it have moved. It takes no
    // buffer slot, because no beat arrives behind it while it waits.
    assign close_pending_nxt[inst] = (close_pending_r[inst] && !close_select_r[inst]) || i_close[inst];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        close_pending_r[inst] <= 1'b0;
      end else begin
        close_pending_r[inst] <= close_pending_nxt[inst];
      end
    end

    always_ff @(posedge clk) begin
      if (i_close[inst]) begin
        close_flags_r[inst] <= i_close_flags[inst];
      end
    end

    // Form the zero closing beat with the truncated flag
    always_comb begin
      close_beat[inst] = '0;
      close_beat[inst].last = 1'b1;
      close_beat[inst].user.truncated = 1'b1;
      close_beat[inst].user.stokes_sat = close_flags_r[inst].stokes_sat;
      close_beat[inst].user.fft_sat = close_flags_r[inst].fft_sat;
      close_beat[inst].user.pfb_sat = close_flags_r[inst].pfb_sat;
      close_beat[inst].user.gap = close_flags_r[inst].gap;
      close_beat[inst].user.invalid = close_flags_r[inst].invalid;
    end
  end

  // Choose the next clock's beat, taking the instances in round-robin order
  // from the one after the last moved. The choice is registered as a one-hot
  // slot select, which keeps the arbiter off the path to the stream port. An
  // instance whose buffer is empty offers its pending close instead.
  assign last_inst_nxt = move ? grant_inst_r : last_inst_r;

  always_comb begin
    grant_nxt = '0;
    grant_inst_nxt = '0;
    for (int step = NUM_INST; step >= 1; step--) begin
      logic [INST_W-1:0] candidate;
      candidate = last_inst_nxt + INST_W'(step);
      if (request_nxt[candidate]) begin
        grant_nxt = '0;
        grant_nxt[candidate] = 1'b1;
        grant_inst_nxt = candidate;
      end
    end
    for (int inst = 0; inst < NUM_INST; inst++) begin
      for (int slot = 0; slot < MERGE_BEATS; slot++) begin
        select_nxt[inst][slot] = grant_nxt[inst] && (buffer_count_nxt[inst] != '0) &&
            (head_nxt[inst] == MERGE_SLOT_W'(slot));
      end
      close_select_nxt[inst] = grant_nxt[inst] && (buffer_count_nxt[inst] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_inst_r <= '0;
      grant_r <= '0;
      grant_inst_r <= '0;
      select_r <= '0;
      close_select_r <= '0;
    end else begin
      last_inst_r <= last_inst_nxt;
      grant_r <= grant_nxt;
      grant_inst_r <= grant_inst_nxt;
      select_r <= select_nxt;
      close_select_r <= close_select_nxt;
    end
  end

  // Read the chosen beat, zero when no beat moves
  assign move = grant_r != '0;

  always_comb begin
    moved = '0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      for (int slot = 0; slot < MERGE_BEATS; slot++) begin
        moved = moved | (buffer_r[inst][slot] & {$bits(cor_stokes_beat_t) {select_r[inst][slot]}});
      end
      moved = moved | (close_beat[inst] & {$bits(cor_stokes_beat_t) {close_select_r[inst]}});
    end
  end

  // Test the moved beat for room against the occupancy at the start of the clock
  assign general_room  = level < FIFO_LEVEL_W'(GENERAL_BEATS);
  assign reserved_free = reserved_r[grant_inst_r] < RESERVED_W'(RESERVED_PER_INST);

  always_comb begin
    state_nxt = state_r[grant_inst_r];
    push = 1'b0;
    drop_start = 1'b0;
    close_truncated = 1'b0;
    unique case (state_r[grant_inst_r])
      PACKET_IDLE: begin
        if (general_room && reserved_free) begin
          push = 1'b1;
          state_nxt = PACKET_SEND;
        end else begin
          drop_start = 1'b1;
          state_nxt  = PACKET_DROP;
        end
      end
      PACKET_SEND: begin
        if (moved.last) begin
          push = 1'b1;
          close_truncated = moved.user.truncated;
          state_nxt = PACKET_IDLE;
        end else if (general_room) begin
          push = 1'b1;
        end else begin
          state_nxt = PACKET_TRUNCATE;
        end
      end
      PACKET_TRUNCATE: begin
        if (moved.last) begin
          push = 1'b1;
          close_truncated = 1'b1;
          state_nxt = PACKET_IDLE;
        end
      end
      default: begin
        if (moved.last) begin
          state_nxt = PACKET_IDLE;
        end
      end
    endcase
    push = push && move;
    drop_start = drop_start && move;
    close_truncated = close_truncated && move;
  end

  assign push_first = push && moved.user.first;
  assign push_last  = push && moved.last;

  always_comb begin
    push_word = '{tid: grant_inst_r, beat: moved};
    push_word.beat.user.truncated = close_truncated;
  end

  // Step the packet states and the reserved places. A packet holds a reserved
  // place from its first beat on, and the place is free from the clock after
  // its last beat is accepted. The second place lets the next packet start
  // while that last beat still waits at the registered port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        state_r[inst] <= PACKET_IDLE;
        reserved_r[inst] <= '0;
      end
      o_trunc_event <= '0;
      o_drop_event  <= '0;
    end else begin
      if (move) begin
        state_r[grant_inst_r] <= state_nxt;
      end
      for (int inst = 0; inst < NUM_INST; inst++) begin
        reserved_r[inst] <= reserved_r[inst] +
            RESERVED_W'(push_first && (grant_inst_r == INST_W'(inst))) -
            RESERVED_W'(pop && head_word.beat.last && (head_word.tid == INST_W'(inst)));
      end
      o_trunc_event <= close_truncated ? grant_r : '0;
      o_drop_event  <= drop_start ? grant_r : '0;
    end
  end

  cor_stokes_fifo #(
      .WIDTH(STOKES_WORD_W),
      .DEPTH(FIFO_BEATS)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_push(push),
      .i_data(push_word),
      .o_valid(fifo_valid),
      .i_pop(pop),
      .o_data(head_bits),
      .o_level(level)
  );

  // Drive the stream from the FIFO's head register, which reads zero while
  // the FIFO is empty
  assign head_word = head_bits;
  assign pop = fifo_valid && i_stokes_tready;
  assign o_stokes_tvalid = fifo_valid;
  assign o_stokes_tdata = head_word.beat.data;
  assign o_stokes_tlast = head_word.beat.last;
  assign o_stokes_tid = head_word.tid;
  assign o_stokes_tuser = head_word.beat.user;

`ifndef SYNTHESIS
  localparam int CLOSE_WAIT_CLOCKS = (MERGE_BEATS + 1) * NUM_INST;

  logic [RESERVED_W-1:0] waiting_last_r[NUM_INST];
  int close_wait_r[NUM_INST];
  logic [FIFO_LEVEL_W-1:0] waiting_last_total;

  // Count the last beats of each instance in the FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        waiting_last_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        waiting_last_r[inst] <= waiting_last_r[inst] +
            RESERVED_W'(push_last && (grant_inst_r == INST_W'(inst))) -
            RESERVED_W'(pop && head_word.beat.last && (head_word.tid == INST_W'(inst)));
      end
    end
  end

  always_comb begin
    waiting_last_total = '0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      waiting_last_total = waiting_last_total + FIFO_LEVEL_W'(waiting_last_r[inst]);
    end
  end

  // Count the clocks a close has waited
  always_ff @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (!rst_n || !close_pending_r[inst]) begin
        close_wait_r[inst] <= 0;
      end else begin
        close_wait_r[inst] <= close_wait_r[inst] + 1;
      end
    end
  end

  // Merge buffers never overflow
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_buffer_checks
    logic packet_open;

    assign packet_open = (state_r[inst] == PACKET_SEND) || (state_r[inst] == PACKET_TRUNCATE);

    a_buffer_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_count_r[inst] <= MERGE_COUNT_W'(MERGE_BEATS));
    a_buffer_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_beat_valid[inst] |-> buffer_count_r[inst] < MERGE_COUNT_W'(MERGE_BEATS) || beat_taken[inst]);

    // A close waits only behind beats of its own packet, so no beat of a later
    // sample enters the buffer before the closing beat has moved
    a_close_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_beat_valid[inst] && close_pending_r[inst] |-> close_select_r[inst]);
    a_close_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_close[inst] |-> !close_pending_r[inst] && !i_beat_valid[inst]);
    a_close_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_select_r[inst] |-> close_pending_r[inst] && buffer_count_r[inst] == '0 && grant_r[inst]);
    a_close_in_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_pending_r[inst] |-> state_r[inst] != PACKET_IDLE || buffer_count_r[inst] != '0);

    // A close leaves within its instance's turns for the beats ahead of it and
    // itself
    a_close_wait :
    assert property (@(posedge clk) disable iff (!rst_n) close_wait_r[inst] < CLOSE_WAIT_CLOCKS);

    // An instance holds one place per started packet whose last beat is not
    // yet accepted, and never more than its own two
    a_reserved_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserved_r[inst] <= RESERVED_W'(RESERVED_PER_INST));
    a_reserved_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(reserved_r[inst]) == 32'(waiting_last_r[inst]) + 32'(packet_open));
    a_reserved_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop && head_word.beat.last && head_word.tid == INST_W'(inst) |-> reserved_r[inst] != '0);
  end

  // One beat moved per clock while any waits, and a last beat always finds its
  // reserved place free, so the reserved places are never overfilled
  a_move_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) move == (request != '0));
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> $onehot(
      grant_r
  ) && grant_r[grant_inst_r] && $onehot(
      {select_r, close_select_r}
  ));
  a_select_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !move |-> select_r == '0 && close_select_r == '0);
  a_last_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_last |-> state_r[grant_inst_r] == PACKET_SEND || state_r[grant_inst_r] == PACKET_TRUNCATE);
  a_first_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) push_first |-> reserved_free && general_room);
  a_reserved_level :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level < FIFO_LEVEL_W'(FIFO_BEATS));
  a_level_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(level) <= GENERAL_BEATS + 32'(waiting_last_total));
  a_general_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !moved.last |-> general_room);

  // Packets open with a first beat and close with a last beat
  a_first_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      move |-> moved.user.first == (state_r[grant_inst_r] == PACKET_IDLE));

  // Stream handshake
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n) o_stokes_tvalid && !i_stokes_tready |=> o_stokes_tvalid);
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n) o_stokes_tvalid && !i_stokes_tready |=> $stable(
      o_stokes_tdata
  ) && $stable(
      o_stokes_tlast
  ) && $stable(
      o_stokes_tid
  ) && $stable(
      o_stokes_tuser
  ));
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !o_stokes_tvalid && !o_stokes_tlast &&
      o_stokes_tdata == '0 && o_stokes_tid == '0 && o_stokes_tuser == '0 &&
      o_trunc_event == '0 && o_drop_event == '0);
`endif

endmodule
