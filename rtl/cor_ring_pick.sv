// Next unpinned segment finder

module cor_ring_pick
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_start,
    input logic i_from_zero,
    input logic [SEG_W-1:0] i_after,
    input logic [MAX_SEGMENTS-1:0] i_pinned,
    input logic [SEG_CNT_W-1:0] i_nseg,
    output logic o_done,
    output logic o_found,
    output logic [SEG_W-1:0] o_segment
);

  localparam int SEG_GROUP = 32;
  localparam int SEG_GROUPS = MAX_SEGMENTS / SEG_GROUP;
  localparam int SEG_GROUP_W = $clog2(SEG_GROUPS);
  localparam int SEG_BIT_W = $clog2(SEG_GROUP);

  typedef logic [SEG_GROUP-1:0] group_bits_t;

  logic [2:0] stage_r;
  logic from_zero_r;
  logic [SEG_W-1:0] after_r;
  group_bits_t [SEG_GROUPS-1:0] pinned_groups;
  group_bits_t range_edge;
  group_bits_t after_edge;
  group_bits_t after_bit;
  logic [SEG_GROUP_W:0] nseg_group;
  logic [SEG_GROUP_W-1:0] after_group;

  logic [SEG_GROUPS-1:0] hi_any_r;
  logic [SEG_GROUPS-1:0] lo_any_r;
  logic [SEG_GROUP_W-1:0] group_r;
  logic use_hi_r;
  logic group_found_r;
  group_bits_t chosen_bits;
  group_bits_t [SEG_GROUPS-1:0] free_groups;
  group_bits_t [SEG_GROUPS-1:0] later_groups;

  assign pinned_groups = i_pinned;
  assign nseg_group = i_nseg[SEG_CNT_W-1:SEG_BIT_W];
  assign after_group = after_r[SEG_W-1:SEG_BIT_W];

  // Thermometer masks shared by every group
  assign range_edge = (group_bits_t'(1) << i_nseg[SEG_BIT_W-1:0]) - 1'b1;
  assign after_bit = group_bits_t'(1) << after_r[SEG_BIT_W-1:0];
  assign after_edge = ~((after_bit << 1) - 1'b1);

  // Free segments of every group, and those after the start point
  always_comb begin
    for (int group = 0; group < SEG_GROUPS; group++) begin
      free_groups[group] = ~pinned_groups[group];
      if (SEG_GROUP_W'(group) == nseg_group[SEG_GROUP_W-1:0] && !nseg_group[SEG_GROUP_W]) begin
        free_groups[group] = free_groups[group] & range_edge;
      end else if ((SEG_GROUP_W + 1)'(group) > nseg_group) begin
        free_groups[group] = '0;
      end
      if (!from_zero_r && SEG_GROUP_W'(group) == after_group) begin
        free_groups[group] = free_groups[group] & ~after_bit;
      end
      later_groups[group] = free_groups[group];
      if (!from_zero_r) begin
        if (SEG_GROUP_W'(group) == after_group) begin
          later_groups[group] = later_groups[group] & after_edge;
        end else if (SEG_GROUP_W'(group) < after_group) begin
          later_groups[group] = '0;
        end
      end
    end
  end

  // Step through the three stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[1:0], i_start};
    end
  end

  always_ff @(posedge clk) begin
    if (i_start) begin
      from_zero_r <= i_from_zero;
      after_r <= i_after;
    end
  end

  // Summarize each group
  always_ff @(posedge clk) begin
    if (stage_r[0]) begin
      for (int group = 0; group < SEG_GROUPS; group++) begin
        hi_any_r[group] <= |later_groups[group];
        lo_any_r[group] <= |free_groups[group];
      end
    end
  end

  // Choose the first group, later ones before the wrap
  always_ff @(posedge clk) begin
    if (stage_r[1]) begin
      group_found_r <= (|hi_any_r) || (|lo_any_r);
      use_hi_r <= |hi_any_r;
      group_r <= '0;
      for (int group = SEG_GROUPS - 1; group >= 0; group--) begin
        if ((|hi_any_r) ? hi_any_r[group] : lo_any_r[group]) begin
          group_r <= SEG_GROUP_W'(group);
        end
      end
    end
  end

  // Choose the first segment inside the group
  assign chosen_bits = use_hi_r ? later_groups[group_r] : free_groups[group_r];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_done  <= 1'b0;
      o_found <= 1'b0;
    end else begin
      o_done <= stage_r[2];
      if (stage_r[2]) begin
        o_found <= group_found_r && (|chosen_bits);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_r[2]) begin
      o_segment <= '0;
      for (int bit_index = SEG_GROUP - 1; bit_index >= 0; bit_index--) begin
        if (chosen_bits[bit_index]) begin
          o_segment <= {group_r, SEG_BIT_W'(bit_index)};
        end
      end
    end
  end

`ifndef SYNTHESIS
  // A found segment lies inside the ring
  a_found_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_done && o_found |-> {1'b0, o_segment} < i_nseg);
  a_found_not_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_done && o_found && !from_zero_r |-> o_segment != after_r);
`endif

endmodule
