// Sifter cluster match

module cor_sifter_match
  import cor_pkg::*;
  import cor_sifter_pkg::*;
(
    input cor_cluster_t i_cluster[MAX_CLUSTERS],
    input logic [MAX_CLUSTERS-1:0] i_open,
    input cor_sift_probe_t i_probe,

    output logic [MAX_CLUSTERS-1:0] o_match,
    output logic [MAX_CLUSTERS-1:0] o_close,
    output logic [MAX_CLUSTERS-1:0] o_weakest
);

  // Compare the peak with every cluster at once
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      logic signed [DM_SPAN_W-1:0] last_dm;
      logic signed [SPAN_W-1:0] lo;
      logic signed [SPAN_W-1:0] hi;
      logic [2:0] best_width;
      logic [2:0] width_gap;
      logic dm_near;
      logic time_near;
      logic width_near;

      last_dm = $signed(DM_SPAN_W'(i_cluster[slot].last_dm));
      lo = $signed(SPAN_W'(i_cluster[slot].lo));
      hi = $signed(SPAN_W'(i_cluster[slot].hi));
      best_width = i_cluster[slot].best_width;

      // DM within the tolerance of the last peak
      dm_near = (last_dm >= $signed(i_probe.dm_lo)) && (last_dm <= $signed(i_probe.dm_hi));

      // Widened peak overlaps the cluster hull
      time_near = (hi >= $signed(i_probe.first)) && (lo <= $signed(i_probe.last));

      // Width ratio to the best peak
      width_gap = (i_probe.width_log2 >= best_width) ? i_probe.width_log2 - best_width :
          best_width - i_probe.width_log2;
      width_near = width_gap <= 3'(i_probe.width_tol);

      o_match[slot] = i_open[slot] && dm_near && time_near && width_near;

      // Clusters the sweep has passed
      o_close[slot] = i_open[slot] && (i_probe.block_end || (last_dm <= $signed(i_probe.dm_lo)));
    end
  end

  // Pick the lowest best S/N, the lowest slot on a tie. Every pair is compared
  // at once and a slot wins when it beats all others, which keeps the pick to
  // one comparator and one AND deep.
  always_comb begin
    logic [MAX_CLUSTERS-1:0] beats[MAX_CLUSTERS];
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      beats[slot] = '0;
    end
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      for (int other = slot + 1; other < MAX_CLUSTERS; other++) begin
        logic not_above;
        not_above = i_cluster[slot].best_snr <= i_cluster[other].best_snr;
        beats[slot][other] = not_above;
        beats[other][slot] = !not_above;
      end
      beats[slot][slot] = 1'b1;
    end
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      o_weakest[slot] = &beats[slot];
    end
  end

endmodule
