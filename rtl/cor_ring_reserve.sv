// Ring writer next-segment reservation

module cor_ring_reserve
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start a reservation, after the current one when the writer moves
    input logic i_kick,
    input logic i_move,

    // Configuration
    input logic [AXI_ADDR_W-1:0] i_ring_base,
    input logic [SEG_LOG2_W-1:0] i_seg_log2,
    input logic [SEG_CNT_W-1:0] i_nseg,
    input logic [MAX_SEGMENTS-1:0] i_pinned,

    // Segment table sequencer, shared with the writer's closes
    input logic i_close_pending,
    input logic i_seq_ready,
    input logic i_seq_done,
    input logic i_seq_ok,
    output logic o_op_valid,
    output logic [SEG_W-1:0] o_op_segment,

    // Reserved segment
    output logic o_idle,
    output logic o_valid,
    output logic [SEG_W-1:0] o_segment,
    output logic [SLOT_SEQ_W-1:0] o_seq,
    output logic [AXI_ADDR_W-1:0] o_addr,
    output logic [AXI_ADDR_W-1:0] o_addr_next,
    output logic o_fail
);

  localparam int BURST_BYTES = RING_BURST_BEATS * BEAT_BYTES;
  localparam int SHIFTED_W = SEG_W + SEG_LOG2_MAX;
  localparam int LOW_W = AXI_ADDR_W / 2;
  localparam int HIGH_W = AXI_ADDR_W - LOW_W;

  typedef enum logic [2:0] {
    RES_IDLE,
    RES_PICK,
    RES_SHIFT,
    RES_SUM,
    RES_OP,
    RES_WAIT
  } res_state_e;

  res_state_e state_r;
  logic valid_r;
  logic [SEG_W-1:0] seg_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [AXI_ADDR_W-1:0] addr_next_r;
  logic [SLOT_SEQ_W-1:0] seq_r;
  logic inflight_r;
  logic [SEG_W-1:0] cand_seg_r;
  logic [SHIFTED_W-1:0] cand_shift_r;
  logic [LOW_W-1:0] cand_low_r;
  logic cand_carry_r;
  logic [HIGH_W-1:0] cand_high_r;
  logic [AXI_ADDR_W-1:0] cand_addr;
  logic [AXI_ADDR_W-1:0] base_shift_sum;
  logic [SEG_W-1:0] pick_after_r;
  logic pick_from_zero_r;
  logic pick_start;
  logic pick_done;
  logic pick_found;
  logic [SEG_W-1:0] pick_segment;
  logic op_take;
  logic granted;

  assign op_take = (state_r == RES_OP) && i_seq_ready && !i_close_pending;
  assign granted = (state_r == RES_WAIT) && i_seq_done && inflight_r && i_seq_ok;
  assign pick_start = i_kick || ((state_r == RES_WAIT) && i_seq_done && !i_seq_ok);

  always_ff @(posedge clk) begin
    if (i_kick) begin
      pick_from_zero_r <= !i_move;
      pick_after_r <= seg_r;
    end
  end

  // Step the reservation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= RES_IDLE;
      valid_r <= 1'b0;
      seq_r <= '0;
      inflight_r <= 1'b0;
    end else begin
      if (i_kick) begin
        valid_r <= 1'b0;
        seq_r   <= i_move ? seq_r + 1'b1 : '0;
      end
      if (op_take) begin
        inflight_r <= 1'b1;
      end else if (i_seq_done) begin
        inflight_r <= 1'b0;
      end
      unique case (state_r)
        RES_IDLE: begin
          if (i_kick) begin
            state_r <= RES_PICK;
          end
        end
        RES_PICK: begin
          if (pick_done) begin
            state_r <= pick_found ? RES_SHIFT : RES_IDLE;
          end
        end
        RES_SHIFT: begin
          state_r <= RES_SUM;
        end
        RES_SUM: begin
          state_r <= RES_OP;
        end
        RES_OP: begin
          if (i_seq_ready && !i_close_pending) begin
            state_r <= RES_WAIT;
          end
        end
        default: begin
          if (i_seq_done && inflight_r) begin
            if (i_seq_ok) begin
              valid_r <= 1'b1;
              state_r <= RES_IDLE;
            end else begin
              state_r <= RES_PICK;
            end
          end
        end
      endcase
    end
  end

  // Form the segment address with the carry split between two clocks. The
  // high half is summed in every clock of RES_OP, which lasts at least one
  // clock before the table can answer.
  assign base_shift_sum = i_ring_base + AXI_ADDR_W'(cand_shift_r);
  assign cand_addr = {cand_high_r, cand_low_r};

  always_ff @(posedge clk) begin
    if (pick_done) begin
      cand_seg_r <= pick_segment;
    end
    if (state_r == RES_SHIFT) begin
      cand_shift_r <= SHIFTED_W'(cand_seg_r) << i_seg_log2;
    end
    if (state_r == RES_SUM) begin
      {cand_carry_r, cand_low_r} <= (LOW_W + 1)'(i_ring_base[LOW_W-1:0]) +
          (LOW_W + 1)'(cand_shift_r[LOW_W-1:0]);
    end
    if (state_r == RES_OP) begin
      cand_high_r <= i_ring_base[AXI_ADDR_W-1:LOW_W] + HIGH_W'(cand_shift_r >> LOW_W) +
          HIGH_W'(cand_carry_r);
    end
    if (granted) begin
      seg_r <= cand_seg_r;
      addr_r <= cand_addr;
      addr_next_r <= cand_addr + AXI_ADDR_W'(BURST_BYTES);
    end
  end

  cor_ring_pick u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(pick_start),
      .i_from_zero(i_kick ? !i_move : pick_from_zero_r),
      .i_after(i_kick ? seg_r : pick_after_r),
      .i_pinned(i_pinned),
      .i_nseg(i_nseg),
      .o_done(pick_done),
      .o_found(pick_found),
      .o_segment(pick_segment)
  );

  assign o_op_valid = state_r == RES_OP;
  assign o_op_segment = cand_seg_r;
  assign o_idle = state_r == RES_IDLE;
  assign o_valid = valid_r;
  assign o_segment = seg_r;
  assign o_seq = seq_r;
  assign o_addr = addr_r;
  assign o_addr_next = addr_next_r;
  assign o_fail = pick_done && !pick_found;

`ifndef SYNTHESIS
  // The split sum equals the full one by the time the table answers
  a_split_sum :
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> cand_addr == base_shift_sum);
  a_next_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_r |-> addr_next_r == addr_r + AXI_ADDR_W'(BURST_BYTES));

  // One reservation operation in flight, taken only from RES_OP
  a_inflight_wait :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_r |-> state_r == RES_WAIT);
  a_valid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) valid_r |-> state_r == RES_IDLE);
`endif

endmodule
