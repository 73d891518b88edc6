// Pin walk quota proof wrapper

module cor_formal_pins_walk
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SEG_CNT_W-1:0] i_nseg,
    input logic i_accept_valid,
    input cor_span_t i_accept,
    input logic [NUM_INST-1:0] i_span_end,
    input logic i_release,
    input logic i_close_valid,
    input logic [SLOT_SEQ_W-1:0] i_close_slot,
    input cor_slot_info_t i_close_info,
    input logic [SLOT_SEQ_W-1:0] i_closed_slots,
    input logic i_pin_ready,
    input logic i_pin_done,
    input cor_pin_op_t i_pin_op,
    input logic i_pin_holdable
);

  logic pin_valid;
  cor_pin_op_t pin_op;
  logic pin_set;
  logic push_valid;
  logic [INST_W-1:0] push_inst;
  cor_pin_entry_t push_entry;
  logic [NUM_INST-1:0] walk_done;
  logic [NUM_INST-1:0] cut;
  logic [NUM_INST-1:0] no_slot;
  logic [SEG_CNT_W-1:0] inst_pinned[NUM_INST];

  cor_ring_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .i_nseg(i_nseg),
      .i_accept_valid(i_accept_valid),
      .i_accept(i_accept),
      .i_span_end(i_span_end),
      .i_release(i_release),
      .i_close_valid(i_close_valid),
      .i_close_slot(i_close_slot),
      .i_close_info(i_close_info),
      .i_closed_slots(i_closed_slots),
      .o_pin_valid(pin_valid),
      .i_pin_ready(i_pin_ready),
      .o_pin_op(pin_op),
      .i_pin_done(i_pin_done),
      .i_pin_op(i_pin_op),
      .i_pin_holdable(i_pin_holdable),
      .o_pin_set(pin_set),
      .o_push_valid(push_valid),
      .o_push_inst(push_inst),
      .o_push_entry(push_entry),
      .o_walk_done(walk_done),
      .o_cut(cut),
      .o_no_slot(no_slot),
      .o_inst_pinned(inst_pinned)
  );

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  // The trigger unit accepts a span only for an instance that holds none, and
  // the dump scheduler ends a span only after its walk is done
  logic [NUM_INST-1:0] holding_r;
  logic [SEG_CNT_W-1:0] quota_r[NUM_INST];
  logic [SEG_CNT_W-1:0] pins_r[NUM_INST];

  always_comb begin
    if (started_r && rst_n && i_accept_valid) begin
      assume (!holding_r[i_accept.inst]);
    end
    if (started_r && rst_n) begin
      assume ((i_span_end & ~walk_done) == '0);
    end
  end

  // Count the pins set since each span was accepted. A release ends every
  // span, and a new span takes precedence over the end of the old one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding_r <= '0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        pins_r[inst]  <= '0;
        quota_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_release) begin
          holding_r[inst] <= 1'b0;
          pins_r[inst] <= '0;
        end else if (i_accept_valid && i_accept.inst == INST_W'(inst)) begin
          holding_r[inst] <= 1'b1;
          pins_r[inst] <= '0;
          quota_r[inst] <= i_accept.quota;
        end else if (i_span_end[inst] || no_slot[inst]) begin
          holding_r[inst] <= 1'b0;
          pins_r[inst] <= '0;
        end else if (pin_set && i_pin_op.inst == INST_W'(inst)) begin
          pins_r[inst] <= pins_r[inst] + 1'b1;
        end
      end
    end
  end

  // Check each instance's pins against the quota of its span
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_quota
    always_ff @(posedge clk) begin
      if (rst_n && live_r) begin
        c_pins_within_quota : assert (pins_r[inst] <= quota_r[inst]);
        if (holding_r[inst]) begin
          c_pins_shown : assert (inst_pinned[inst] == pins_r[inst]);
        end
        if (pin_set && i_pin_op.inst == INST_W'(inst)) begin
          c_pin_room : assert (holding_r[inst] && pins_r[inst] < quota_r[inst]);
        end
      end
    end
  end

  // Cases the cover run must reach
  always_comb begin
    if (rst_n && live_r) begin
      v_quota_reached : cover (pins_r[0] == quota_r[0] && quota_r[0] == SEG_CNT_W'(2));
      v_walk_cut : cover (cut[0]);
    end
  end

endmodule
