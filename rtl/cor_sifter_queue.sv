// Candidate queue of one instance

module cor_sifter_queue
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_push,
    input cor_cand_t i_cand,
    output logic o_full,

    output logic [QUEUE_LEVEL_W-1:0] o_level,
    output cor_cand_t o_head,
    input logic i_pop
);

  localparam int CAND_BITS = $bits(cor_cand_t);
  localparam logic [QUEUE_LEVEL_W-1:0] FULL_LEVEL = QUEUE_LEVEL_W'(QUEUE_DEPTH);

  logic fifo_ready;
  logic fifo_valid;
  logic [CAND_BITS-1:0] fifo_data;
  logic [QUEUE_LEVEL_W-1:0] fifo_level;
  logic push;
  logic pop;

  cor_fifo #(
      .WIDTH(CAND_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data(i_cand),
      .o_valid(fifo_valid),
      .i_ready(pop),
      .o_data(fifo_data),
      .o_level(fifo_level)
  );

  // Count a candidate only once it can be popped. A pushed word takes two
  // clocks to reach the head of the RAM FIFO, so the level shown to software
  // stays 0 until then, and every pop it allows is honoured.
  assign o_full = (fifo_level == FULL_LEVEL) || !fifo_ready;
  assign push = i_push && !o_full;
  assign pop = i_pop && fifo_valid;
  assign o_level = fifo_valid ? fifo_level : '0;
  assign o_head = fifo_valid ? cor_cand_t'(fifo_data) : '0;

`ifndef SYNTHESIS
  // Track one queued candidate at a time. The tracked entry has ahead_r
  // entries before it, it must reach the head exactly when ahead_r is 0, and
  // it must leave with its own data, so no entry is lost, duplicated or
  // reordered around it.
  logic tracking_r;
  cor_cand_t tracked_r;
  logic [QUEUE_LEVEL_W-1:0] ahead_r;
  logic [QUEUE_LEVEL_W-1:0] pushed_level;

  assign pushed_level = fifo_level - QUEUE_LEVEL_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_r <= 1'b0;
      ahead_r <= '0;
    end else if (tracking_r) begin
      if (pop) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end else if (push) begin
      tracking_r <= 1'b1;
      tracked_r <= i_cand;
      ahead_r <= pushed_level;
    end
  end

  // Immediate checks over the tracker
  always_ff @(posedge clk) begin
    if (rst_n && tracking_r) begin
      c_ahead_bound : assert (ahead_r < fifo_level);
      if (fifo_valid && ahead_r == '0) begin
        c_tracked_head : assert (fifo_data == tracked_r);
      end
    end
  end

  // Same checks as concurrent properties
  a_tracked_level :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_r |-> ahead_r < fifo_level);
  a_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking_r && fifo_valid && ahead_r == '0 |-> fifo_data == tracked_r);
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_level < FULL_LEVEL);
  a_pop_shown :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> o_level != '0);
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) o_level <= FULL_LEVEL);
`endif

endmodule
