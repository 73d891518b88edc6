// Ring writer slot landing

module cor_ring_landing
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_admit,
    input logic i_answer,
    input logic i_close,
    output logic [SLOT_SEQ_W-1:0] o_finished_slots
);

  localparam int BURST_COUNT_W = 16;
  localparam int MARKS = 4;
  localparam int MARK_PTR_W = $clog2(MARKS);
  localparam int MARK_COUNT_W = $clog2(MARKS + 1);

  logic [SLOT_SEQ_W-1:0] finished_slots_r;
  logic [BURST_COUNT_W-1:0] admitted_r;
  logic [BURST_COUNT_W-1:0] answered_r;
  logic [BURST_COUNT_W-1:0] mark_r[MARKS];
  logic [MARK_PTR_W-1:0] mark_head_r;
  logic [MARK_PTR_W-1:0] mark_tail_r;
  logic [MARK_COUNT_W-1:0] mark_count_r;
  logic [BURST_COUNT_W-1:0] mark_gap;
  logic slot_landed;

  // A slot is finished once every burst admitted before its close has been answered, so that a
  // dump never reads memory that a ring write has yet to reach
  assign mark_gap = answered_r - mark_r[mark_head_r];
  assign slot_landed = (mark_count_r != '0) && !mark_gap[BURST_COUNT_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_r <= '0;
      answered_r <= '0;
      mark_head_r <= '0;
      mark_tail_r <= '0;
      mark_count_r <= '0;
      finished_slots_r <= '0;
    end else begin
      admitted_r <= admitted_r + BURST_COUNT_W'(i_admit);
      answered_r <= answered_r + BURST_COUNT_W'(i_answer);
      if (i_clear) begin
        mark_head_r <= '0;
        mark_tail_r <= '0;
        mark_count_r <= '0;
        finished_slots_r <= '0;
      end else begin
        if (i_close) begin
          mark_tail_r <= mark_tail_r + 1'b1;
        end
        if (slot_landed) begin
          mark_head_r <= mark_head_r + 1'b1;
          finished_slots_r <= finished_slots_r + 1'b1;
        end
        mark_count_r <= mark_count_r + MARK_COUNT_W'(i_close) - MARK_COUNT_W'(slot_landed);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_close) begin
      mark_r[mark_tail_r] <= admitted_r + BURST_COUNT_W'(i_admit);
    end
  end

  assign o_finished_slots = finished_slots_r;

`ifndef SYNTHESIS
  // Slots close far enough apart that the marks never overflow
  a_mark_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_close |-> mark_count_r < MARK_COUNT_W'(MARKS) || slot_landed);

  // No answer arrives for a burst that was never admitted
  logic [BURST_COUNT_W-1:0] unanswered;
  assign unanswered = admitted_r - answered_r;
  a_answers_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !unanswered[BURST_COUNT_W-1]);
`endif

endmodule
