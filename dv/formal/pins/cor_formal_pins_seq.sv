// Segment table sequencer pin proof wrapper

module cor_formal_pins_seq
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_wr_valid,
    input cor_seg_req_t i_wr_req,
    input logic i_move,
    input logic i_rd_valid,
    input logic [SEG_W-1:0] i_rd_segment,
    input logic i_pin_valid,
    input cor_pin_op_t i_pin_op,
    input logic i_pin_set,
    input logic [NUM_INST-1:0] i_unpin
);

  logic clearing;
  logic wr_ready;
  logic wr_done;
  logic wr_ok;
  logic rd_ready;
  logic rd_done;
  logic pin_ready;
  logic pin_done;
  cor_pin_op_t pin_op;
  logic pin_holdable;
  cor_seg_entry_t entry;
  logic [MAX_SEGMENTS-1:0] pinned;
  logic [SEG_W-1:0] cur_r;

  cor_ring_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .i_clear(i_clear),
      .o_clearing(clearing),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_req(i_wr_req),
      .o_wr_done(wr_done),
      .o_wr_ok(wr_ok),
      .i_cur_segment(cur_r),
      .i_rd_valid(i_rd_valid),
      .o_rd_ready(rd_ready),
      .i_rd_segment(i_rd_segment),
      .o_rd_done(rd_done),
      .i_pin_valid(i_pin_valid),
      .o_pin_ready(pin_ready),
      .i_pin_op(i_pin_op),
      .o_pin_done(pin_done),
      .o_pin_op(pin_op),
      .o_pin_holdable(pin_holdable),
      .i_pin_set(i_pin_set),
      .o_entry(entry),
      .i_unpin(i_unpin),
      .o_pinned(pinned)
  );

  logic asked_r;
  logic [SEG_W-1:0] asked_seg_r;
  logic res_valid_r;
  logic [SEG_W-1:0] res_seg_r;

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  // The writer clears the table only while it has no operation and holds one
  // reservation at a time, and the walk sets a pin only on a holdable slot
  // that the sequencer has just read
  always_comb begin
    if (rst_n) begin
      if (i_clear) begin
        assume (!i_wr_valid && !clearing);
      end
      if (i_pin_set) begin
        assume (pin_done && pin_holdable);
      end
      if (i_wr_valid && i_wr_req.op == SEG_OP_RESERVE) begin
        assume (!res_valid_r && !asked_r);
      end
    end
  end

  // The writer's view of its reservation. It moves only to a segment that
  // the sequencer has reserved for it, and reserves again after each move.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_r <= '0;
      asked_r <= 1'b0;
      res_valid_r <= 1'b0;
    end else begin
      asked_r <= i_wr_valid && wr_ready && (i_wr_req.op == SEG_OP_RESERVE);
      asked_seg_r <= i_wr_req.segment;
      if (i_clear) begin
        res_valid_r <= 1'b0;
      end else if (i_move && res_valid_r) begin
        cur_r <= res_seg_r;
        res_valid_r <= 1'b0;
      end else if (asked_r && wr_done && wr_ok) begin
        res_valid_r <= 1'b1;
        res_seg_r   <= asked_seg_r;
      end
    end
  end

  // Count each instance's pins
  logic [SEG_CNT_W-1:0] pin_count[NUM_INST];

  always_comb begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      pin_count[inst] = '0;
      for (int seg = 0; seg < MAX_SEGMENTS; seg++) begin
        pin_count[inst] = pin_count[inst] + SEG_CNT_W'(u_seq.pins_r[inst][seg]);
      end
    end
  end

  // Count the pins each instance has set since its last unpin
  logic [SEG_CNT_W-1:0] set_count_r[NUM_INST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        set_count_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_clear || i_unpin[inst]) begin
          set_count_r[inst] <= '0;
        end else if (pin_done && i_pin_set && pin_op.inst == INST_W'(inst) &&
                     !u_seq.pins_r[inst][pin_op.segment]) begin
          set_count_r[inst] <= set_count_r[inst] + 1'b1;
        end
      end
    end
  end

  // Check the writer's segments and the pin counts
  always_ff @(posedge clk) begin
    if (rst_n && live_r) begin
      c_current_unpinned : assert (!pinned[cur_r]);
      if (res_valid_r) begin
        c_reserved_unpinned : assert (!pinned[res_seg_r]);
      end
      if (asked_r && wr_done && wr_ok) begin
        c_reserve_unpinned : assert (!pinned[asked_seg_r]);
      end
    end
  end

  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_count
    always_ff @(posedge clk) begin
      if (rst_n && live_r) begin
        c_pins_counted : assert (pin_count[inst] == set_count_r[inst]);
      end
    end
  end

  // Cases the cover run must reach
  always_comb begin
    if (rst_n && live_r) begin
      v_pin_beside_reservation : cover (pin_done && i_pin_set && res_valid_r);
      v_reservation_refused : cover (asked_r && wr_done && !wr_ok);
      v_move_with_pins : cover (i_move && res_valid_r && pinned != '0);
    end
  end

endmodule
