// Admission sums and window compares

module cor_regs_admit_scan
  import cor_pkg::*;
#(
    parameter int NEED_W = 28,
    parameter int END_W = AXI_ADDR_W + 1,
    parameter int QUOTA_SUM_W = SEG_CNT_W + 2,
    parameter int LOAD_SUM_W = AXIL_DATA_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Request under check
    input logic i_sel_valid,
    input logic [INST_W-1:0] i_sel,
    input logic [SEG_CNT_W-1:0] i_quota,
    input logic [AXI_ADDR_W-1:0] i_window_base,
    input logic [END_W-1:0] i_end,
    input logic [NEED_W-1:0] i_chan_need[NUM_INST],
    input logic [NEED_W-1:0] i_chan_held_need[NUM_INST],

    // State in force and held for a restart
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_cfg_t i_inst_held[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [AXIL_DATA_W-1:0] i_inst_load[NUM_INST],
    input logic [SEG_CNT_W-1:0] i_inst_pinned[NUM_INST],
    input cor_window_t i_ring_window,
    input logic i_ring_enabled,

    output logic [QUOTA_SUM_W-1:0] o_quota_sum,
    output logic [LOAD_SUM_W-1:0] o_load_pairs[NUM_INST/2],
    output logic o_overlap,
    output logic o_ring_overlap,
    output logic o_chan_size_bad
);

  localparam int LOW_W = AXI_ADDR_W / 2;
  localparam int HIGH_W = END_W - LOW_W;
  localparam int WINDOWS = 2 * NUM_INST;

  cor_window_t window[WINDOWS];
  logic [WINDOWS-1:0] live;
  logic [WINDOWS-1:0] other;
  logic [LOW_W:0] end_low_r[WINDOWS];
  logic [HIGH_W-1:0] end_high_r[WINDOWS];
  logic [HIGH_W-1:0] end_high_carry_r[WINDOWS];
  logic [END_W-1:0] window_end[WINDOWS];
  logic [END_W-1:0] ring_end_r;
  logic [WINDOWS-1:0] overlap_r;
  logic [WINDOWS-1:0] ring_overlap_r;
  logic ring_hit_r;
  logic [SEG_CNT_W-1:0] quota_terms[NUM_INST];
  logic [SEG_CNT_W-1:0] quota_term;

  // List the window in force of every instance, then the one held for its
  // restart. The two differ only while the restart waits for the block boundary.
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      window[k] = i_inst_cfg[k].window;
      window[NUM_INST+k] = i_inst_held[k].window;
    end
    for (int w = 0; w < WINDOWS; w++) begin
      live[w]  = i_inst_state[w%NUM_INST] != INST_IDLE;
      other[w] = INST_W'(w % NUM_INST) != i_sel;
    end
  end

  // Track the end of every window. The halves of a sum are added apart, with
  // the upper half both with and without the carry, so that no 41-bit carry
  // chain follows the configuration register.
  always_ff @(posedge clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      end_low_r[w] <= (LOW_W + 1)'(window[w].base[LOW_W-1:0]) + (LOW_W + 1)'(window[w].size[LOW_W-1:0]);
      end_high_r[w] <= HIGH_W'(window[w].base[AXI_ADDR_W-1:LOW_W]) +
          HIGH_W'(window[w].size[AXI_ADDR_W-1:LOW_W]);
      end_high_carry_r[w] <= HIGH_W'(window[w].base[AXI_ADDR_W-1:LOW_W]) +
          HIGH_W'(window[w].size[AXI_ADDR_W-1:LOW_W]) + 1'b1;
    end
    ring_end_r <= END_W'(i_ring_window.base) + END_W'(i_ring_window.size);
  end

  // Pick the upper half by the lower carry
  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      window_end[w] = {
        end_low_r[w][LOW_W] ? end_high_carry_r[w] : end_high_r[w], end_low_r[w][LOW_W-1:0]
      };
    end
  end

  // Sum pin quotas with the new quota in place, as a tree of pairs
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      if (i_sel_valid && (INST_W'(k) == i_sel)) begin
        quota_term = i_quota;
      end else if (i_inst_state[k] != INST_IDLE) begin
        quota_term = i_inst_cfg[k].pin_quota;
      end else begin
        quota_term = '0;
      end
      quota_terms[k] = (i_inst_pinned[k] > quota_term) ? i_inst_pinned[k] : quota_term;
    end
    o_quota_sum = '0;
    for (int pair = 0; pair < NUM_INST / 2; pair++) begin
      o_quota_sum = o_quota_sum + (QUOTA_SUM_W'(quota_terms[2*pair]) + QUOTA_SUM_W'(quota_terms[2*pair+1]));
    end
  end

  // Pair the loads of the other running instances, the pairs are added a clock later
  always_comb begin
    for (int pair = 0; pair < NUM_INST / 2; pair++) begin
      o_load_pairs[pair] = '0;
      for (int k = 2 * pair; k < 2 * pair + 2; k++) begin
        if ((INST_W'(k) != i_sel) && (i_inst_state[k] == INST_RUNNING)) begin
          o_load_pairs[pair] = o_load_pairs[pair] + LOAD_SUM_W'(i_inst_load[k]);
        end
      end
    end
  end

  // Compare the new window and the ring with every window that can be in
  // force, one register per window, so that the results are ORed a clock later.
  // The ring end stands for the ring only when its range check passes, the one
  // case in which a ring overlap is reported.
  always_ff @(posedge clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      overlap_r[w] <= other[w] && live[w] && (END_W'(i_window_base) < window_end[w]) &&
          (END_W'(window[w].base) < i_end);
      ring_overlap_r[w] <= live[w] && (END_W'(i_ring_window.base) < window_end[w]) &&
          (END_W'(window[w].base) < ring_end_r);
    end
    ring_hit_r <= i_ring_enabled && (END_W'(i_window_base) < ring_end_r) &&
        (END_W'(i_ring_window.base) < i_end);
  end

  assign o_overlap = (|overlap_r) || ring_hit_r;
  assign o_ring_overlap = |ring_overlap_r;

  // Running instances against the new channel count, in force and held
  always_comb begin
    o_chan_size_bad = 1'b0;
    for (int k = 0; k < NUM_INST; k++) begin
      if ((i_inst_state[k] == INST_RUNNING) &&
          ((i_inst_cfg[k].window.size < AXI_ADDR_W'(i_chan_need[k])) ||
           (i_inst_held[k].window.size < AXI_ADDR_W'(i_chan_held_need[k])))) begin
        o_chan_size_bad = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // The window ends added in halves equal the whole sums
  logic [END_W-1:0] full_end_r[WINDOWS];

  always_ff @(posedge clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      full_end_r[w] <= END_W'(window[w].base) + END_W'(window[w].size);
    end
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_end_check
    a_window_end :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> window_end[w] == full_end_r[w]);
  end
`endif

endmodule
