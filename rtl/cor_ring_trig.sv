// Trigger span, checks and token buckets

module cor_ring_trig
  import cor_pkg::*;
  import cor_ring_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests from the sifter
    input logic i_trig_valid,
    output logic o_trig_ready,
    input cor_trig_t i_trig,
    input logic [NUM_INST-1:0] i_trig_drop_event,

    // Configuration and state
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [FRAME_W-1:0] i_start_frame[NUM_INST],
    input cor_mode_e i_mode,
    input logic [SEG_LOG2_W-1:0] i_seg_log2,
    input logic i_ring_accepting,

    // Accepted spans and their ends
    output logic o_accept_valid,
    output cor_span_t o_accept,
    input logic [NUM_INST-1:0] i_no_slot,
    input logic [NUM_INST-1:0] i_span_end,
    input logic i_release,

    // Status
    output logic [NUM_INST-1:0] o_span_busy,
    output logic [SEG_CNT_W-1:0] o_token_level[NUM_INST],
    output logic [NUM_INST-1:0] o_refused_event,
    output cor_trig_refuse_e o_refuse_reason[NUM_INST]
);

  localparam int FRAC_W = 28;
  localparam int HALF_W = FRAME_W / 2;
  localparam int LOW_PROD_W = HALF_W + NT_W;
  localparam int DELAY_PROD_W = DM_W + DMSTEP_W;
  localparam int DELAY_SUM_W = DELAY_PROD_W + 1;
  localparam int DELAY_FRAMES_W = DELAY_SUM_W + 1 - DELAY_FRAC_BITS;
  localparam int BACK_W = MAX_BOXCAR_LOG2 + NT_W + 1;
  localparam int FORWARD_W = DELAY_FRAMES_W + NT_W + 1;
  localparam int LENGTH_W = FORWARD_W + 1;
  localparam int BYTES_W = LENGTH_W + 2;
  localparam int NEED_W = SEG_CNT_W + 1;
  localparam int SHIFT_W = 5;
  localparam int STAGES = 10;

  // Request carried down the pipeline
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [FRAME_W-1:0] sample;
    logic [DM_W-1:0] dm;
    logic [2:0] width_log2;
    logic [NT_W-1:0] nt;
    logic [DM0_W-1:0] dm0;
    logic [DMSTEP_W-1:0] dmstep;
    logic tree;
    logic [SWEEP_W-1:0] sweep;
    logic [15:0] pre;
    logic [15:0] post;
    logic [FRAME_W-1:0] start_frame;
    logic radix3;
    logic [SHIFT_W-1:0] shift;
  } request_t;

  logic [STAGES-1:0] valid_r;
  request_t req_r[STAGES];

  // Span arithmetic, one stage after another
  logic [LOW_PROD_W-1:0] low_prod_r;
  logic [HALF_W-1:0] high_prod_r;
  logic [DELAY_PROD_W-1:0] delay_prod_r;
  logic [BACK_W-1:0] width_frames_r;
  logic [FRAME_W-1:0] sample_frames_r;
  logic [DELAY_SUM_W-1:0] delay_r;
  logic [BACK_W-1:0] back_r[2:5];
  logic [FRAME_W-1:0] peak_frame_r[3:5];
  logic [DELAY_FRAMES_W-1:0] delay_frames_r;
  logic [FRAME_W-1:0] span_start_r[4:9];
  logic [FORWARD_W-1:0] forward_prod_r;
  logic [FORWARD_W-1:0] forward_r;
  logic [FRAME_W-1:0] span_end_r[6:9];
  logic [LENGTH_W-1:0] length_r;
  logic [BYTES_W-1:0] bytes_r;
  logic [BYTES_W-1:0] rounded_r;
  logic [BYTES_W-1:0] segments;
  logic [NEED_W-1:0] need_r;

  // Decision state
  logic [NUM_INST-1:0] busy_r;
  logic [SLOT_SEQ_W-1:0] trigger_r[NUM_INST];
  logic [FRAC_W-1:0] frac_r[NUM_INST];
  logic [NUM_INST-1:0] carry_r;
  logic [SEG_CNT_W-1:0] whole_r[NUM_INST];
  logic [NUM_INST-1:0] no_slot_pending_r;
  logic [NUM_INST-1:0] drop_pending_r;
  logic alive_r;

  logic [INST_W-1:0] last_inst;
  logic decide;
  cor_trig_refuse_e verdict;
  logic accept;
  logic [NUM_INST-1:0] charge;
  logic [NUM_INST-1:0] decide_refuse;
  logic [NUM_INST-1:0][SEG_CNT_W-1:0] depth_all;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // Every request is taken at once, so the sifter's trigger queue never fills
  assign o_trig_ready = alive_r;

  // Take the request with its instance's settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_trig_valid && o_trig_ready};
    end
  end

  always_ff @(posedge clk) begin
    request_t entry;
    logic [3:0] quarter_log2;
    entry.inst = i_trig.inst;
    entry.sample = i_trig.cand.sample[FRAME_W-1:0];
    entry.dm = i_trig.cand.dm;
    entry.width_log2 = i_trig.cand.width_log2;
    entry.nt = i_inst_cfg[i_trig.inst].nt;
    entry.dm0 = i_inst_cfg[i_trig.inst].dm0;
    entry.dmstep = i_inst_cfg[i_trig.inst].dm_step;
    entry.tree = i_inst_cfg[i_trig.inst].tree.tree;
    entry.sweep = i_trig.sweep;
    entry.pre = i_inst_cfg[i_trig.inst].dump_pre;
    entry.post = i_inst_cfg[i_trig.inst].dump_post;
    entry.start_frame = i_start_frame[i_trig.inst];
    entry.radix3 = mode_radix3(i_mode);
    // The frame is 4M bytes, 2^(log2 + 2) times 1 or 3
    quarter_log2 = mode_log2(i_mode) + 4'd2;
    entry.shift = i_seg_log2 - SHIFT_W'(quarter_log2);
    if (i_trig_valid && o_trig_ready) begin
      req_r[0] <= entry;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) begin
        req_r[stage] <= req_r[stage-1];
      end
    end
  end

  // Multiply the sample, the trial delay and the boxcar width
  always_ff @(posedge clk) begin
    if (valid_r[0]) begin
      low_prod_r <= req_r[0].sample[HALF_W-1:0] * req_r[0].nt;
      high_prod_r <= HALF_W'(req_r[0].sample[FRAME_W-1:HALF_W] * req_r[0].nt);
      delay_prod_r <= req_r[0].dm * req_r[0].dmstep;
      width_frames_r <= (BACK_W'(req_r[0].nt) << req_r[0].width_log2) - BACK_W'(req_r[0].nt);
    end
  end

  // Sum the products
  always_ff @(posedge clk) begin
    if (valid_r[1]) begin
      sample_frames_r <= FRAME_W'(low_prod_r) + {high_prod_r, HALF_W'(0)};
      delay_r <= DELAY_SUM_W'(req_r[1].dm0) + DELAY_SUM_W'(delay_prod_r);
      back_r[2] <= width_frames_r + BACK_W'(req_r[1].pre);
    end
  end

  // Place the peak and round the delay up to whole samples, plus one. A tree
  // trial's sweep is its delay in whole samples.
  always_ff @(posedge clk) begin
    if (valid_r[2]) begin
      peak_frame_r[3] <= req_r[2].start_frame + sample_frames_r;
      if (req_r[2].tree) begin
        delay_frames_r <= DELAY_FRAMES_W'(req_r[2].sweep) + 1'b1;
      end else begin
        delay_frames_r <= DELAY_FRAMES_W'((DELAY_SUM_W + 1)'(delay_r) + (DELAY_SUM_W + 1)'(511) >>
                                          DELAY_FRAC_BITS);
      end
      back_r[3] <= back_r[2];
    end
  end

  // Start of the span and the frames after the peak
  always_ff @(posedge clk) begin
    if (valid_r[3]) begin
      span_start_r[4] <= peak_frame_r[3] - FRAME_W'(back_r[3]);
      forward_prod_r <= FORWARD_W'(delay_frames_r * req_r[3].nt);
      peak_frame_r[4] <= peak_frame_r[3];
      back_r[4] <= back_r[3];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[4]) begin
      forward_r <= forward_prod_r + FORWARD_W'(req_r[4].post);
      peak_frame_r[5] <= peak_frame_r[4];
      back_r[5] <= back_r[4];
      span_start_r[5] <= span_start_r[4];
    end
  end

  // End of the span and its length
  always_ff @(posedge clk) begin
    if (valid_r[5]) begin
      span_end_r[6] <= peak_frame_r[5] + FRAME_W'(forward_r);
      length_r <= LENGTH_W'(forward_r) + LENGTH_W'(back_r[5]);
      span_start_r[6] <= span_start_r[5];
    end
  end

  // Scale the length by three for the radix-3 sizes, then round up to segments
  always_ff @(posedge clk) begin
    if (valid_r[6]) begin
      bytes_r <= req_r[6].radix3 ? BYTES_W'(length_r) + (BYTES_W'(length_r) << 1) : BYTES_W'(length_r);
      span_end_r[7] <= span_end_r[6];
      span_start_r[7] <= span_start_r[6];
    end
    if (valid_r[7]) begin
      rounded_r <= bytes_r + ((BYTES_W'(1) << req_r[7].shift) - 1'b1);
      span_end_r[8] <= span_end_r[7];
      span_start_r[8] <= span_start_r[7];
    end
  end

  // Count the segments, one more for a span that starts inside a segment
  assign segments = rounded_r >> req_r[8].shift;

  always_ff @(posedge clk) begin
    if (valid_r[8]) begin
      need_r <= (segments >= BYTES_W'(2 ** NEED_W - 1)) ? '1 : NEED_W'(segments) + 1'b1;
      span_end_r[9] <= span_end_r[8];
      span_start_r[9] <= span_start_r[8];
    end
  end

  // Check the request
  assign decide = valid_r[STAGES-1];
  assign last_inst = req_r[STAGES-1].inst;

  always_comb begin
    verdict = TRIG_OK;
    if (!i_ring_accepting) begin
      verdict = TRIG_RING_OFF;
    end else if (i_inst_state[last_inst] != INST_RUNNING) begin
      verdict = TRIG_INST_OFF;
    end else if (busy_r[last_inst]) begin
      verdict = TRIG_BUSY;
    end else if (need_r > NEED_W'(i_inst_cfg[last_inst].pin_quota)) begin
      verdict = TRIG_QUOTA;
    end else if (need_r > NEED_W'(whole_r[last_inst])) begin
      verdict = TRIG_TOKENS;
    end
  end

  assign accept = decide && (verdict == TRIG_OK);

  always_comb begin
    charge = '0;
    decide_refuse = '0;
    if (decide) begin
      charge[last_inst] = accept;
      decide_refuse[last_inst] = !accept;
    end
  end

  // Hand the span on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_accept_valid <= 1'b0;
    end else begin
      o_accept_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      o_accept.inst <= last_inst;
      o_accept.span_start <= span_start_r[9];
      o_accept.span_end <= span_end_r[9];
      o_accept.quota <= i_inst_cfg[last_inst].pin_quota;
      o_accept.trigger <= trigger_r[last_inst];
    end
  end

  // Hold spans and number the triggers
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_inst
    logic [FRAC_W:0] frac_sum;
    logic [SEG_CNT_W+1:0] whole_sum;
    logic [SEG_CNT_W-1:0] depth;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_r[inst] <= 1'b0;
        trigger_r[inst] <= '0;
      end else begin
        if (charge[inst]) begin
          busy_r[inst] <= 1'b1;
          trigger_r[inst] <= trigger_r[inst] + 1'b1;
        end else if (i_span_end[inst] || i_release) begin
          busy_r[inst] <= 1'b0;
        end
      end
    end

    // Refill the bucket, carrying into the whole tokens one clock later
    assign depth = i_inst_cfg[inst].token_depth;
    assign depth_all[inst] = depth;
    assign frac_sum = (FRAC_W + 1)'(frac_r[inst]) + (FRAC_W + 1)'(i_inst_cfg[inst].token_rate);
    assign whole_sum = (SEG_CNT_W + 2)'(whole_r[inst]) + (SEG_CNT_W + 2)'(carry_r[inst]) -
        (charge[inst] ? (SEG_CNT_W + 2)'(need_r) : '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frac_r[inst]  <= '0;
        carry_r[inst] <= 1'b0;
        whole_r[inst] <= '0;
      end else if (whole_sum >= (SEG_CNT_W + 2)'(depth)) begin
        frac_r[inst]  <= '0;
        carry_r[inst] <= 1'b0;
        whole_r[inst] <= depth;
      end else begin
        frac_r[inst]  <= frac_sum[FRAC_W-1:0];
        carry_r[inst] <= frac_sum[FRAC_W];
        whole_r[inst] <= SEG_CNT_W'(whole_sum);
      end
    end

    assign o_token_level[inst] = whole_r[inst];

    // Count refusals, the walk's and the sifter's one clock after a clash
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        no_slot_pending_r[inst] <= 1'b0;
        drop_pending_r[inst] <= 1'b0;
        o_refused_event[inst] <= 1'b0;
        o_refuse_reason[inst] <= TRIG_OK;
      end else begin
        o_refused_event[inst] <= 1'b0;
        no_slot_pending_r[inst] <= no_slot_pending_r[inst] || i_no_slot[inst];
        drop_pending_r[inst] <= drop_pending_r[inst] || i_trig_drop_event[inst];
        if (decide_refuse[inst]) begin
          o_refused_event[inst] <= 1'b1;
          o_refuse_reason[inst] <= verdict;
        end else if (no_slot_pending_r[inst] || i_no_slot[inst]) begin
          o_refused_event[inst]   <= 1'b1;
          o_refuse_reason[inst]   <= TRIG_NO_SLOT;
          no_slot_pending_r[inst] <= 1'b0;
        end else if (drop_pending_r[inst] || i_trig_drop_event[inst]) begin
          o_refused_event[inst] <= 1'b1;
          o_refuse_reason[inst] <= TRIG_FIFO_FULL;
          drop_pending_r[inst]  <= 1'b0;
        end
      end
    end
  end

  assign o_span_busy = busy_r;

`ifndef SYNTHESIS
  // The bucket never passes its depth and a charge never exceeds the level
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_checks
    a_charge_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge[inst] |-> NEED_W'(whole_r[inst]) >= need_r);
    a_level_within_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        whole_r[inst] <= depth_all[inst] || whole_r[inst] <= $past(
        depth_all[inst]
    ));

    // A refusal waiting for its clock is never overwritten
    a_no_slot_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_no_slot[inst] |-> !no_slot_pending_r[inst]);
    a_drop_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_trig_drop_event[inst] |-> !drop_pending_r[inst]);

    // A span is accepted only when none is held
    a_one_span :
    assert property (@(posedge clk) disable iff (!rst_n) charge[inst] |-> !busy_r[inst]);
    a_end_held :
    assert property (@(posedge clk) disable iff (!rst_n) i_span_end[inst] |-> busy_r[inst]);
  end

  // The span is never empty
  a_need_two :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> need_r >= NEED_W'(2));
`endif

endmodule
