// Commit admission checks

module cor_regs_admit
  import cor_pkg::*;
#(
    parameter bit TREE_ENABLE = 1'b0,
    localparam int REQ_ID_W = 3,
    localparam int REQ_CHAN = NUM_INST,
    localparam int REQ_RING = NUM_INST + 1
) (
    input logic clk,
    input logic rst_n,

    // Requests in bus order, instances 0 to NUM_INST-1, then REQ_CHAN and REQ_RING
    input logic i_push_valid,
    input logic [REQ_ID_W-1:0] i_push_id,

    // Instances
    input cor_inst_cfg_t i_inst_shadow[NUM_INST],
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_cfg_t i_inst_held[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [AXIL_DATA_W-1:0] i_inst_load[NUM_INST],
    input logic [SEG_CNT_W-1:0] i_inst_pinned[NUM_INST],

    // Channelizer
    input cor_mode_e i_chan_active_mode,
    input cor_mode_e i_chan_mode,
    input cor_mode_e i_chan_new_mode,

    // Ring
    input cor_window_t i_ring_window,
    input logic i_ring_enabled,
    input logic [SEG_LOG2_W-1:0] i_ring_seg_log2,
    input logic [SEG_CNT_W-1:0] i_ring_nseg,

    // Results
    output logic [NUM_INST-1:0] o_inst_done,
    output logic o_chan_done,
    output logic o_ring_done,
    output logic o_accept,
    output cor_commit_e o_result,
    output logic [AXIL_DATA_W-1:0] o_load
);

  localparam int NEED_W = 28;
  localparam int END_W = AXI_ADDR_W + 1;
  localparam int END_LOW_W = AXI_ADDR_W / 2;
  localparam int END_HIGH_W = END_W - END_LOW_W;
  localparam int RING_SIZE_W = SEG_CNT_W + 32;
  localparam int RING_END_W = RING_SIZE_W + 1;
  localparam int QUOTA_SUM_W = SEG_CNT_W + 2;
  localparam int LOAD_SUM_W = AXIL_DATA_W + 2;
  localparam int PROD_W = NDM_W + DMSTEP_W;
  localparam int DBOT_W = PROD_W + 1;
  localparam int DMAX_W = DBOT_W - DELAY_FRAC_BITS + 1;
  localparam int JOBS_W = NDM_W - 5;
  localparam int SPLIT_W = 3;
  localparam int PART_W = 20;
  localparam int FETCH_W = PART_W;
  localparam int WORK_W = 28;
  localparam int NFNT_W = NF_W + NT_W;
  localparam int EXTRA_W = 12;
  localparam int SUM_W = 22;
  // Scale 8 W + N_f E by 2^10 so that 2^20 stands for N_DM / (N_f N_t) = 1, the unit of LOAD_LIMIT.
  // A block costs W x C/32 + E x M/256 clocks in a period of 64 N_t M clocks.
  localparam int LOAD_SHIFT = 10;
  // The tree load's numerator at M = 256 needs one bit more than the direct one
  localparam int LOAD_NUM_W = SUM_W + LOAD_SHIFT + 1;
  localparam int SHORTEST_BLOCK = 64;
  localparam int RING_BYTES_LOG2 = 14;
  localparam int TRIAL_CLOCKS_LOG2 = 7;
  localparam int JOB_TRIALS_LOG2 = 6;
  localparam int TILE_LOG2 = 4;
  localparam int TILES_W = DMAX_W - TILE_LOG2 + 1;
  localparam int FETCH_CLOCKS_PER_TILE = 9;
  localparam logic [DBOT_W-1:0] DELAY_LIMIT = DBOT_W'(MAX_DELAY) << DELAY_FRAC_BITS;
  localparam logic [DMSTEP_W-1:0] STEP_LIMIT = DMSTEP_W'(8) << DELAY_FRAC_BITS;
  localparam logic [END_W-1:0] ADDR_SPACE = END_W'(1) << AXI_ADDR_W;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_I_CAPTURE,
    ST_I_PREP,
    ST_I_BOUNDS,
    ST_I_DELAY,
    ST_I_TILES,
    ST_I_JOBS,
    ST_I_EXTRA,
    ST_I_WEIGH,
    ST_I_PARTS,
    ST_I_MERGE,
    ST_I_SUM,
    ST_I_DIVIDE,
    ST_I_WAIT,
    ST_I_TOTAL,
    ST_I_DECIDE,
    ST_C_NEED,
    ST_C_DECIDE,
    ST_R_SIZE,
    ST_R_END,
    ST_R_DECIDE
  } state_e;

  // Whether N_f divides M
  function automatic logic nf_divides(cor_mode_e mode, logic [NF_W-1:0] nf);
    unique case (nf)
      5'd1, 5'd2, 5'd4, 5'd8, 5'd16: return 1'b1;
      5'd3, 5'd6, 5'd12: return mode_radix3(mode);
      default: return 1'b0;
    endcase
  endfunction

  // Instance channels C = M / N_f, zero when N_f does not divide M
  function automatic logic [CHAN_CNT_W-1:0] inst_channels(cor_mode_e mode, logic [NF_W-1:0] nf);
    logic [CHAN_CNT_W-1:0] channels;
    logic [CHAN_CNT_W-1:0] pow2;
    channels = mode_channels(mode);
    pow2 = CHAN_CNT_W'(1) << mode_log2(mode);
    unique case (nf)
      5'd1: return channels;
      5'd2: return channels >> 1;
      5'd4: return channels >> 2;
      5'd8: return channels >> 3;
      5'd16: return channels >> 4;
      5'd3: return mode_radix3(mode) ? pow2 : '0;
      5'd6: return mode_radix3(mode) ? pow2 >> 1 : '0;
      5'd12: return mode_radix3(mode) ? pow2 >> 2 : '0;
      default: return '0;
    endcase
  endfunction

  // Whether a tree configuration's plan was built for another channel count than M / N_f
  function automatic logic plan_differs(cor_mode_e mode, logic [NF_W-1:0] nf, logic tree,
                                        logic [PLAN_CHAN_W-1:0] chans);
    return tree && (inst_channels(mode, nf) != CHAN_CNT_W'(chans));
  endfunction

  // Clocks of a job's first window load that the job before may not cover,
  // E = max(0, min(128 g, 9 T) - 64)
  function automatic logic [EXTRA_W-1:0] overlap_extra(logic [PART_W-1:0] shorter);
    return (shorter > PART_W'(SHORTEST_BLOCK)) ? EXTRA_W'(shorter - PART_W'(SHORTEST_BLOCK)) : '0;
  endfunction

  // Window bytes for the ring (16,384 bytes per channel) and the 320-byte records
  function automatic logic [NEED_W-1:0] window_need(logic [CHAN_CNT_W-1:0] channels,
                                                    logic [NDM_W-1:0] ndm);
    return (NEED_W'(channels) << RING_BYTES_LOG2) + (NEED_W'(ndm) << 8) + (NEED_W'(ndm) << 6);
  endfunction

  localparam int REQ_DEPTH = NUM_INST + 2;
  localparam int QUEUE_CNT_W = $clog2(REQ_DEPTH + 1);

  state_e state_r;
  logic [INST_W-1:0] sel_r;
  logic sel_valid_r;
  logic [REQ_ID_W-1:0] queue_r[REQ_DEPTH];
  logic [QUEUE_CNT_W-1:0] count_r;
  logic [REQ_ID_W-1:0] head;
  logic pop;

  // Captured instance request
  logic [NDM_W-1:0] ndm_r;
  logic [DM0_W-1:0] dm0_r;
  logic [DMSTEP_W-1:0] step_r;
  logic [NT_W-1:0] nt_r;
  logic [NF_W-1:0] nf_r;
  logic [1:0] sk_code_r;
  cor_window_t window_r;
  logic [SEG_CNT_W-1:0] quota_r;
  cor_tree_cfg_t tree_r;

  // Intermediate results
  logic range_bad_r;
  logic plan_bad_r;
  logic step_bad_r;
  logic delay_bad_r;
  logic nf_bad_r;
  logic size_bad_r;
  logic align_bad_r;
  logic overlap_bad_r;
  logic quota_bad_r;
  logic load_bad_r;
  logic [PROD_W-1:0] prod_r;
  logic [DBOT_W-1:0] dbot_r;
  logic [DMAX_W-1:0] dmax_r;
  logic [FETCH_W-1:0] fetch_r;
  logic [NFNT_W-1:0] nfnt_r;
  logic [JOBS_W-1:0] jobs_r;
  logic [NEED_W-1:0] need_r;
  logic [NEED_W-1:0] need_active_r;
  logic [END_W-1:0] end_r;
  logic [END_LOW_W:0] end_low_r;
  logic [QUOTA_SUM_W-1:0] quota_sum_r;
  logic [LOAD_SUM_W-1:0] others_load_r;
  logic [PART_W-1:0] high_r;
  logic [PART_W-1:0] low_r;
  logic [PART_W-1:0] shorter_high_r;
  logic [PART_W-1:0] shorter_low_r;
  logic [EXTRA_W-1:0] extra_high_r;
  logic [EXTRA_W-1:0] extra_low_r;
  logic [JOBS_W-1:0] low_jobs_r;
  logic [WORK_W-1:0] high_lsbs_r;
  logic [WORK_W-1:0] high_msbs_r;
  logic [WORK_W-1:0] low_lsbs_r;
  logic [WORK_W-1:0] low_msbs_r;
  logic [WORK_W-1:0] part_high_r;
  logic [WORK_W-1:0] part_low_r;
  logic [WORK_W-1:0] work_r;
  logic [LOAD_NUM_W-1:0] load_r;

  // Channel and ring checks
  logic [NUM_INST-1:0] chan_nf_bad_r;
  logic [NUM_INST-1:0] chan_plan_bad_r;
  logic [NEED_W-1:0] chan_need_r[NUM_INST];
  logic [NEED_W-1:0] chan_held_need_r[NUM_INST];
  logic ring_range_bad_r;
  logic [RING_SIZE_W-1:0] ring_size_r;
  logic [RING_END_W-1:0] ring_new_end_r;

  // Results
  logic [NUM_INST-1:0] inst_done_r;
  logic chan_done_r;
  logic ring_done_r;
  logic accept_r;
  cor_commit_e result_r;
  logic [AXIL_DATA_W-1:0] result_load_r;

  // Dividers
  logic jobs_start;
  logic jobs_busy;
  logic [NDM_W-1:0] jobs_quot;
  logic [JOBS_W-1:0] jobs_rem;
  logic load_start;
  logic load_busy;
  logic [LOAD_NUM_W-1:0] load_num;
  logic [LOAD_NUM_W-1:0] load_quot;
  logic [NFNT_W-1:0] load_rem;
  logic [LOAD_NUM_W-1:0] tree_num;
  logic [NFNT_W-1:0] tree_den;

  // Combinational helpers
  logic [QUOTA_SUM_W-1:0] quota_sum;
  logic [LOAD_SUM_W-1:0] load_pairs[NUM_INST/2];
  logic [LOAD_SUM_W-1:0] others_load;
  logic [LOAD_SUM_W-1:0] load_pairs_r[NUM_INST/2];
  logic overlap_any;
  logic ring_overlap_any;
  logic chan_size_bad;
  logic [TILES_W-1:0] tiles;
  logic [PART_W-1:0] compute_low;
  logic [PART_W-1:0] compute_high;
  logic done_any;

  assign done_any = |inst_done_r || chan_done_r || ring_done_r;

  // Queue requests in the order the bus took them
  assign head = queue_r[0];
  assign pop = (state_r == ST_IDLE) && (count_r != '0) && !done_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + QUEUE_CNT_W'(i_push_valid) - QUEUE_CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < REQ_DEPTH; slot++) begin
      if (pop) begin
        queue_r[slot] <= (slot + 1 < REQ_DEPTH) ? queue_r[(slot+1)%REQ_DEPTH] : '0;
      end
      if (i_push_valid && (QUEUE_CNT_W'(slot) == count_r - QUEUE_CNT_W'(pop))) begin
        queue_r[slot] <= i_push_id;
      end
    end
  end

  // Sums and window compares over the instances
  cor_regs_admit_scan #(
      .NEED_W(NEED_W),
      .END_W(END_W),
      .QUOTA_SUM_W(QUOTA_SUM_W),
      .LOAD_SUM_W(LOAD_SUM_W)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .i_sel_valid(sel_valid_r),
      .i_sel(sel_r),
      .i_quota(quota_r),
      .i_window_base(window_r.base),
      .i_end(end_r),
      .i_chan_need(chan_need_r),
      .i_chan_held_need(chan_held_need_r),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_held(i_inst_held),
      .i_inst_state(i_inst_state),
      .i_inst_load(i_inst_load),
      .i_inst_pinned(i_inst_pinned),
      .i_ring_window(i_ring_window),
      .i_ring_enabled(i_ring_enabled),
      .o_quota_sum(quota_sum),
      .o_load_pairs(load_pairs),
      .o_overlap(overlap_any),
      .o_ring_overlap(ring_overlap_any),
      .o_chan_size_bad(chan_size_bad)
  );

  always_comb begin
    others_load = '0;
    for (int pair = 0; pair < NUM_INST / 2; pair++) begin
      others_load = others_load + load_pairs_r[pair];
    end
  end

  // Fetch bound and compute clocks of a job
  assign tiles = TILES_W'((dmax_r + DMAX_W'(BLOCK_SAMPLES + TILE_SAMPLES - 1)) >> TILE_LOG2) + 1'b1;
  assign compute_low = PART_W'(jobs_quot) << TRIAL_CLOCKS_LOG2;
  assign compute_high = PART_W'(jobs_quot + 1'b1) << TRIAL_CLOCKS_LOG2;

  // Scale the work by 2^10, saturating values only an out-of-range request reaches
  assign load_num = (work_r >= WORK_W'(1 << SUM_W)) ? '1 :
      LOAD_NUM_W'({work_r[SUM_W-1:0], LOAD_SHIFT'(0)});

  assign jobs_start = (state_r == ST_I_BOUNDS);
  assign load_start = (state_r == ST_I_DIVIDE);

  cor_regs_divider #(
      .NUM_W(NDM_W),
      .DEN_W(JOBS_W)
  ) u_jobs_divider (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(jobs_start),
      .i_num(ndm_r),
      .i_den(jobs_r),
      .o_busy(jobs_busy),
      .o_quot(jobs_quot),
      .o_rem(jobs_rem)
  );

  // Tree load terms from the captured request, settled long before the divide
  cor_regs_admit_tree #(
      .NUM_W(LOAD_NUM_W),
      .DEN_W(NFNT_W)
  ) u_tree (
      .clk(clk),
      .i_entries(tree_r.entries),
      .i_ndm(ndm_r),
      .i_nt(nt_r),
      .i_mode(i_chan_mode),
      .o_num(tree_num),
      .o_den(tree_den)
  );

  cor_regs_divider #(
      .NUM_W(LOAD_NUM_W),
      .DEN_W(NFNT_W)
  ) u_load_divider (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(load_start),
      .i_num(tree_r.tree ? tree_num : load_num),
      .i_den(tree_r.tree ? tree_den : nfnt_r),
      .o_busy(load_busy),
      .o_quot(load_quot),
      .o_rem(load_rem)
  );

  // Step through one check at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
      sel_r <= '0;
      sel_valid_r <= 1'b0;
      inst_done_r <= '0;
      chan_done_r <= 1'b0;
      ring_done_r <= 1'b0;
      accept_r <= 1'b0;
      result_r <= COMMIT_OK;
      result_load_r <= '0;
    end else begin
      inst_done_r <= '0;
      chan_done_r <= 1'b0;
      ring_done_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          // Wait one clock after a result so the requester sees it first
          if (pop) begin
            sel_r <= INST_W'(head);
            sel_valid_r <= (head < REQ_ID_W'(NUM_INST));
            if (head == REQ_ID_W'(REQ_CHAN)) begin
              state_r <= ST_C_NEED;
            end else if (head == REQ_ID_W'(REQ_RING)) begin
              state_r <= ST_R_SIZE;
            end else begin
              state_r <= ST_I_CAPTURE;
            end
          end
        end
        ST_I_CAPTURE: state_r <= ST_I_PREP;
        ST_I_PREP: state_r <= ST_I_BOUNDS;
        ST_I_BOUNDS: state_r <= ST_I_DELAY;
        ST_I_DELAY: state_r <= ST_I_TILES;
        ST_I_TILES: state_r <= ST_I_JOBS;
        ST_I_JOBS: begin
          if (!jobs_busy) begin
            state_r <= ST_I_EXTRA;
          end
        end
        ST_I_EXTRA: state_r <= ST_I_WEIGH;
        ST_I_WEIGH: state_r <= ST_I_PARTS;
        ST_I_PARTS: state_r <= ST_I_MERGE;
        ST_I_MERGE: state_r <= ST_I_SUM;
        ST_I_SUM: state_r <= ST_I_DIVIDE;
        ST_I_DIVIDE: state_r <= ST_I_WAIT;
        ST_I_WAIT: begin
          if (!load_busy) begin
            state_r <= ST_I_TOTAL;
          end
        end
        ST_I_TOTAL: state_r <= ST_I_DECIDE;
        ST_I_DECIDE: begin
          inst_done_r[sel_r] <= 1'b1;
          accept_r <= 1'b0;
          result_load_r <= load_r[AXIL_DATA_W-1:0];
          if (range_bad_r) begin
            result_r <= COMMIT_RANGE;
          end else if (delay_bad_r && !tree_r.tree) begin
            result_r <= COMMIT_DELAY;
          end else if (step_bad_r && !tree_r.tree) begin
            result_r <= COMMIT_STEP;
          end else if (nf_bad_r) begin
            result_r <= COMMIT_NF;
          end else if (plan_bad_r) begin
            result_r <= COMMIT_PLAN;
          end else if (size_bad_r) begin
            result_r <= COMMIT_WINDOW_SIZE;
          end else if (overlap_bad_r) begin
            result_r <= COMMIT_WINDOW_OVERLAP;
          end else if (quota_bad_r) begin
            result_r <= COMMIT_QUOTA;
          end else if (load_bad_r) begin
            result_r <= COMMIT_LOAD;
          end else begin
            result_r <= COMMIT_OK;
            accept_r <= 1'b1;
          end
          state_r <= ST_IDLE;
        end
        ST_C_NEED: state_r <= ST_C_DECIDE;
        ST_C_DECIDE: begin
          chan_done_r <= 1'b1;
          accept_r <= 1'b0;
          if (|chan_nf_bad_r) begin
            result_r <= COMMIT_NF;
          end else if (|chan_plan_bad_r) begin
            result_r <= COMMIT_PLAN;
          end else if (chan_size_bad) begin
            result_r <= COMMIT_WINDOW_SIZE;
          end else begin
            result_r <= COMMIT_OK;
            accept_r <= 1'b1;
          end
          state_r <= ST_IDLE;
        end
        ST_R_SIZE: state_r <= ST_R_END;
        ST_R_END: state_r <= ST_R_DECIDE;
        ST_R_DECIDE: begin
          ring_done_r <= 1'b1;
          accept_r <= 1'b0;
          if (ring_range_bad_r) begin
            result_r <= COMMIT_RANGE;
          end else if (ring_new_end_r > RING_END_W'(ADDR_SPACE)) begin
            result_r <= COMMIT_WINDOW_SIZE;
          end else if (ring_overlap_any) begin
            result_r <= COMMIT_WINDOW_OVERLAP;
          end else if (quota_bad_r) begin
            result_r <= COMMIT_QUOTA;
          end else begin
            result_r <= COMMIT_OK;
            accept_r <= 1'b1;
          end
          state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Compute the checks
  always_ff @(posedge clk) begin
    unique case (state_r)
      ST_I_CAPTURE: begin
        ndm_r <= i_inst_shadow[sel_r].ndm;
        dm0_r <= i_inst_shadow[sel_r].dm0;
        step_r <= i_inst_shadow[sel_r].dm_step;
        nt_r <= i_inst_shadow[sel_r].nt;
        nf_r <= i_inst_shadow[sel_r].nf;
        sk_code_r <= i_inst_shadow[sel_r].sk_code;
        window_r <= i_inst_shadow[sel_r].window;
        quota_r <= i_inst_shadow[sel_r].pin_quota;
        tree_r <= i_inst_shadow[sel_r].tree;
        end_low_r <= (END_LOW_W + 1)'(i_inst_shadow[sel_r].window.base[END_LOW_W-1:0]) +
            (END_LOW_W + 1)'(i_inst_shadow[sel_r].window.size[END_LOW_W-1:0]);
      end
      ST_I_PREP: begin
        // Refuse tree mode in a build without the tree executor, and a plan
        // with fewer entries than roots
        range_bad_r <= (ndm_r == '0) || (ndm_r > NDM_W'(MAX_DM)) || (nt_r == '0) ||
            (nt_r > NT_W'(MAX_NT)) || (nf_r == '0) || (nf_r > NF_W'(MAX_NF)) ||
            (sk_code_r == 2'd3) ||
            (tree_r.tree && (!TREE_ENABLE || (tree_r.entries < ENTRY_IDX_W'(ndm_r))));
        plan_bad_r <= plan_differs(
            i_chan_mode, nf_r, tree_r.tree, tree_r.chans
        ) || plan_differs(
            i_chan_active_mode, nf_r, tree_r.tree, tree_r.chans
        );
        step_bad_r <= step_r > STEP_LIMIT;
        prod_r <= PROD_W'(ndm_r - 1'b1) * PROD_W'(step_r);
        nfnt_r <= NFNT_W'(nf_r) * NFNT_W'(nt_r);
        jobs_r <= JOBS_W'(((NDM_W + 1)'(ndm_r) + (NDM_W + 1)'(NUM_LANES - 1)) >> JOB_TRIALS_LOG2);
        // Check N_f and the window size at the M in force and at the M of the
        // last accepted mode commit, which differ while a mode change is pending
        nf_bad_r <= !nf_divides(i_chan_mode, nf_r) || !nf_divides(i_chan_active_mode, nf_r);
        need_r <= window_need(inst_channels(i_chan_mode, nf_r), ndm_r);
        need_active_r <= window_need(inst_channels(i_chan_active_mode, nf_r), ndm_r);
        // Finish the window end from the low half added at capture, which
        // keeps the 41-bit carry chain out of one clock
        end_r <= {
          END_HIGH_W'(window_r.base[AXI_ADDR_W-1:END_LOW_W]) +
              END_HIGH_W'(window_r.size[AXI_ADDR_W-1:END_LOW_W]) + END_HIGH_W'(end_low_r[END_LOW_W]),
          end_low_r[END_LOW_W-1:0]
        };
        align_bad_r <= window_r.base[11:0] != '0;
      end
      ST_I_BOUNDS: begin
        dbot_r <= DBOT_W'(dm0_r) + DBOT_W'(prod_r);
        size_bad_r <= align_bad_r || (window_r.size < AXI_ADDR_W'(need_r)) ||
            (window_r.size < AXI_ADDR_W'(need_active_r)) || (end_r > ADDR_SPACE);
        quota_sum_r <= quota_sum;
        load_pairs_r <= load_pairs;
      end
      ST_I_DELAY: begin
        overlap_bad_r <= overlap_any;
        others_load_r <= others_load;
        delay_bad_r <= dbot_r >= DELAY_LIMIT;
        dmax_r <= DMAX_W'((dbot_r + DBOT_W'((1 << DELAY_FRAC_BITS) - 1)) >> DELAY_FRAC_BITS);
        quota_bad_r <= (quota_sum_r != '0) &&
            ((quota_sum_r + QUOTA_SUM_W'(2)) > QUOTA_SUM_W'(i_ring_nseg));
      end
      ST_I_TILES: begin
        fetch_r <= FETCH_W'(tiles) * FETCH_W'(FETCH_CLOCKS_PER_TILE);
      end
      ST_I_JOBS: begin
        high_r <= (compute_high > PART_W'(fetch_r)) ? compute_high : PART_W'(fetch_r);
        low_r <= (compute_low > PART_W'(fetch_r)) ? compute_low : PART_W'(fetch_r);
        shorter_high_r <= (compute_high < PART_W'(fetch_r)) ? compute_high : PART_W'(fetch_r);
        shorter_low_r <= (compute_low < PART_W'(fetch_r)) ? compute_low : PART_W'(fetch_r);
        low_jobs_r <= jobs_r - jobs_rem;
      end
      ST_I_EXTRA: begin
        extra_high_r <= overlap_extra(shorter_high_r);
        extra_low_r  <= overlap_extra(shorter_low_r);
      end
      // Weigh each job's clocks by 8 and its first window's overlap by N_f
      ST_I_WEIGH: begin
        high_r <= (high_r << 3) + PART_W'(nf_r) * PART_W'(extra_high_r);
        low_r  <= (low_r << 3) + PART_W'(nf_r) * PART_W'(extra_low_r);
      end
      // Split the job-count multiplies over two clocks to meet the clock period
      ST_I_PARTS: begin
        high_lsbs_r <= WORK_W'(jobs_rem[SPLIT_W-1:0]) * WORK_W'(high_r);
        high_msbs_r <= WORK_W'(jobs_rem[JOBS_W-1:SPLIT_W]) * WORK_W'(high_r);
        low_lsbs_r  <= WORK_W'(low_jobs_r[SPLIT_W-1:0]) * WORK_W'(low_r);
        low_msbs_r  <= WORK_W'(low_jobs_r[JOBS_W-1:SPLIT_W]) * WORK_W'(low_r);
      end
      ST_I_MERGE: begin
        part_high_r <= high_lsbs_r + (high_msbs_r << SPLIT_W);
        part_low_r  <= low_lsbs_r + (low_msbs_r << SPLIT_W);
      end
      ST_I_SUM: begin
        work_r <= part_high_r + part_low_r;
      end
      ST_I_WAIT: begin
        load_r <= load_quot + LOAD_NUM_W'(load_rem != '0);
      end
      ST_I_TOTAL: begin
        load_bad_r <= (others_load_r + LOAD_SUM_W'(load_r)) > LOAD_SUM_W'(LOAD_LIMIT);
      end
      ST_C_NEED: begin
        for (int k = 0; k < NUM_INST; k++) begin
          chan_nf_bad_r[k] <= (i_inst_state[k] == INST_RUNNING) && (!nf_divides(
              i_chan_new_mode, i_inst_cfg[k].nf
          ) || !nf_divides(
              i_chan_new_mode, i_inst_held[k].nf
          ));
          chan_need_r[k] <= window_need(
              inst_channels(i_chan_new_mode, i_inst_cfg[k].nf), i_inst_cfg[k].ndm
          );
          chan_held_need_r[k] <= window_need(
              inst_channels(i_chan_new_mode, i_inst_held[k].nf), i_inst_held[k].ndm
          );
          chan_plan_bad_r[k] <= (i_inst_state[k] == INST_RUNNING) && (plan_differs(
              i_chan_new_mode, i_inst_cfg[k].nf, i_inst_cfg[k].tree.tree, i_inst_cfg[k].tree.chans
          ) || plan_differs(
              i_chan_new_mode,
              i_inst_held[k].nf,
              i_inst_held[k].tree.tree,
              i_inst_held[k].tree.chans
          ));
        end
      end
      ST_R_SIZE: begin
        ring_range_bad_r <= (i_ring_nseg < SEG_CNT_W'(2)) ||
            (i_ring_nseg > SEG_CNT_W'(MAX_SEGMENTS)) ||
            (i_ring_seg_log2 < SEG_LOG2_W'(SEG_LOG2_MIN)) ||
            (i_ring_seg_log2 > SEG_LOG2_W'(SEG_LOG2_MAX));
        ring_size_r <= RING_SIZE_W'(i_ring_nseg) << i_ring_seg_log2;
      end
      ST_R_END: begin
        ring_new_end_r <= RING_END_W'(i_ring_window.base) + RING_END_W'(ring_size_r);
        quota_bad_r <= (quota_sum != '0) && ((quota_sum + QUOTA_SUM_W'(2)) > QUOTA_SUM_W'(i_ring_nseg));
      end
      default: ;
    endcase
  end

  assign o_inst_done = inst_done_r;
  assign o_chan_done = chan_done_r;
  assign o_ring_done = ring_done_r;
  assign o_accept = accept_r;
  assign o_result = result_r;
  assign o_load = result_load_r;

`ifndef SYNTHESIS
  // The window end added in two halves equals the whole sum
  a_end_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == ST_I_BOUNDS |-> end_r == END_W'(window_r.base) + END_W'(window_r.size));

  // One result at a time
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {inst_done_r, chan_done_r, ring_done_r}
  ));

  // Every requester waits at most once, so the queue never overflows
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_push_valid |-> (count_r < QUEUE_CNT_W'(REQ_DEPTH)) || pop);

  // An accepted commit carries no refusal reason
  a_accept_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_any && accept_r |-> result_r == COMMIT_OK);

  // An accepted instance load is within the limit
  a_load_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|inst_done_r) && accept_r |-> result_load_r <= AXIL_DATA_W'(LOAD_LIMIT));

  // Divider results are read only when ready
  a_divider_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r inside {ST_I_PARTS, ST_I_TOTAL} |-> !jobs_busy && !load_busy);

  // The tree load terms see one request and one M from capture to the divide,
  // because mode commits are decided by this block one at a time
  a_tree_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r inside {ST_I_BOUNDS, ST_I_DELAY, ST_I_TILES, ST_I_JOBS, ST_I_PARTS, ST_I_MERGE,
      ST_I_SUM, ST_I_DIVIDE} |-> $stable(
      {tree_r, ndm_r, nt_r, i_chan_mode}
  ));

  // A tree instance is accepted only in a build with the tree executor, with
  // at least as many entries as roots
  a_tree_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|inst_done_r) && accept_r |-> !tree_r.tree || (TREE_ENABLE && (tree_r.entries >= ENTRY_IDX_W'(ndm_r))));

  // Whether two windows share a byte
  function automatic logic windows_meet(cor_window_t a, cor_window_t b);
    return (END_W'(a.base) < END_W'(a.base) + END_W'(a.size)) &&
        (END_W'(b.base) < END_W'(b.base) + END_W'(b.size)) &&
        (END_W'(a.base) < END_W'(b.base) + END_W'(b.size)) &&
        (END_W'(b.base) < END_W'(a.base) + END_W'(a.size));
  endfunction

  cor_window_t live_window[2*NUM_INST];
  logic [2*NUM_INST-1:0] live;
  logic windows_clash;
  logic ring_clash;
  logic nf_clash;
  logic plan_clash;
  cor_inst_cfg_t live_cfg[2*NUM_INST];

  // Collect every window that can be in force, the active and the held one of each instance
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      live_window[k] = i_inst_cfg[k].window;
      live_window[NUM_INST+k] = i_inst_held[k].window;
      live_cfg[k] = i_inst_cfg[k];
      live_cfg[NUM_INST+k] = i_inst_held[k];
      live[k] = i_inst_state[k] != INST_IDLE;
      live[NUM_INST+k] = i_inst_state[k] != INST_IDLE;
    end
  end

  // Compare windows of different instances, the ring, and N_f against both M
  always_comb begin
    windows_clash = 1'b0;
    ring_clash = 1'b0;
    nf_clash = 1'b0;
    for (int a = 0; a < 2 * NUM_INST; a++) begin
      for (int b = 0; b < 2 * NUM_INST; b++) begin
        if ((a % NUM_INST != b % NUM_INST) && live[a] && live[b] && windows_meet(
                live_window[a], live_window[b]
            )) begin
          windows_clash = 1'b1;
        end
      end
      if (i_ring_enabled && live[a] && windows_meet(i_ring_window, live_window[a])) begin
        ring_clash = 1'b1;
      end
    end
    plan_clash = 1'b0;
    for (int c = 0; c < 2 * NUM_INST; c++) begin
      if ((i_inst_state[c%NUM_INST] == INST_RUNNING) && (plan_differs(
              i_chan_mode, live_cfg[c].nf, live_cfg[c].tree.tree, live_cfg[c].tree.chans
          ) || plan_differs(
              i_chan_active_mode, live_cfg[c].nf, live_cfg[c].tree.tree, live_cfg[c].tree.chans
          ))) begin
        plan_clash = 1'b1;
      end
    end
    for (int k = 0; k < NUM_INST; k++) begin
      if ((i_inst_state[k] == INST_RUNNING) && !(nf_divides(
              i_chan_mode, i_inst_cfg[k].nf
          ) && nf_divides(
              i_chan_mode, i_inst_held[k].nf
          ) && nf_divides(
              i_chan_active_mode, i_inst_cfg[k].nf
          ) && nf_divides(
              i_chan_active_mode, i_inst_held[k].nf
          ))) begin
        nf_clash = 1'b1;
      end
    end
  end

  // No two windows that can be in force at once overlap
  a_windows_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !windows_clash);

  // The enabled ring overlaps no window that can be in force
  a_ring_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_clash);

  // Every N_f that can be in force divides every M that can be in force with it
  a_nf_divides :
  assert property (@(posedge clk) disable iff (!rst_n) !nf_clash);

  // Every tree configuration that can be in force has its plan's channel
  // count at every M that can be in force with it
  a_plan_channels :
  assert property (@(posedge clk) disable iff (!rst_n) !plan_clash);
`endif

endmodule
