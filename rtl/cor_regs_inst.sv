// Search instance register group

module cor_regs_inst
  import cor_pkg::*;
  import cor_regs_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, already decoded to this group
    input logic i_wr_valid,
    input logic [7:0] i_wr_offset,
    input logic [AXIL_DATA_W-1:0] i_wr_data,
    input logic [7:0] i_rd_offset,
    output logic [AXIL_DATA_W-1:0] o_rd_data,

    // Admission
    output logic o_commit_push,
    output cor_inst_cfg_t o_shadow,
    input logic i_commit_done,
    input logic i_commit_accept,
    input cor_commit_e i_commit_result,
    input logic [AXIL_DATA_W-1:0] i_commit_load,
    output logic [AXIL_DATA_W-1:0] o_load,

    // Instance control
    output cor_inst_cfg_t o_cfg,
    output cor_inst_cfg_t o_held,
    output cor_inst_state_e o_state,
    output logic o_restart,
    input logic i_fault,
    input cor_fault_e i_fault_cause,
    input logic i_plan_fault,
    input cor_plan_rule_e i_plan_rule,
    input logic [ENTRY_IDX_W-1:0] i_plan_entry,
    input logic i_epoch_change,
    input logic [FRAME_W-1:0] i_start_frame,
    input logic [TIME_W-1:0] i_ring_samples,

    // Candidate queue and search events
    input logic [QUEUE_LEVEL_W-1:0] i_cand_level,
    input cor_cand_t i_cand_head,
    output logic o_cand_pop,
    input logic i_cand_event,
    input logic i_excise_event,
    input logic i_quota_drop_event,
    input logic i_queue_drop_event,
    input logic i_trig_refused_event,
    input logic i_block_done,

    // Triggers, pins and dumps
    input cor_trig_refuse_e i_trig_refuse_reason,
    input logic i_span_busy,
    input logic [SEG_CNT_W-1:0] i_pinned,
    input logic [SEG_CNT_W-1:0] i_token_level,
    input logic i_dump_event,
    input logic i_dump_done_event,
    input logic i_sk_flag_event,
    input logic [SAT_INC_W-1:0] i_tree_sat_count,
    output logic o_irq
);

  localparam int COUNT_W = 32;
  localparam int BLOCK_LOG2 = $clog2(BLOCK_SAMPLES);
  localparam int BLOCK_NUM_W = TIME_W - BLOCK_LOG2 + 1;

  cor_inst_cfg_t shadow_r;
  cor_inst_cfg_t pend_cfg_r;
  cor_inst_cfg_t cfg_r;
  cor_inst_cfg_t target_r;
  cor_inst_cfg_t target_cfg;
  logic defer_r;
  logic [BLOCK_NUM_W-1:0] defer_block_r;
  logic [BLOCK_NUM_W-1:0] next_block;
  logic restart_change;
  logic defer_start;
  logic defer_end;
  logic start_now;
  cor_inst_state_e state_r;
  cor_fault_e cause_r;
  cor_commit_e result_r;
  logic req_r;
  logic void_r;
  logic restart_r;
  logic [AXIL_DATA_W-1:0] load_r;
  logic [INST_IRQ_W-1:0] irq_status_r;
  logic [INST_IRQ_W-1:0] irq_enable_r;
  logic [INST_IRQ_W-1:0] irq_set;
  logic cmd_write;
  logic commit_cmd;
  logic stop_cmd;
  logic clear_cmd;
  logic busy_refuse;
  logic commit_take;
  logic fault_taken;
  logic stop_taken;
  logic clear_taken;
  logic late_busy;
  logic accept;
  logic refuse;
  logic mode_restart;
  logic [FRAME_W-1:0] start_frame_r;
  logic [QUEUE_LEVEL_W-1:0] cand_level_r;
  cor_cand_t cand_head_r;
  logic pop_r;
  logic pop_cmd;
  logic [COUNT_W-1:0] excised_count;
  logic [COUNT_W-1:0] quota_drop_count;
  logic [COUNT_W-1:0] queue_drop_count;
  logic [COUNT_W-1:0] trig_refused_count;
  logic [COUNT_W-1:0] block_count;
  logic [COUNT_W-1:0] dump_count;
  logic [COUNT_W-1:0] sk_flag_count;
  logic [COUNT_W-1:0] tree_sat_count;
  logic plan_fault_taken;
  cor_plan_rule_e plan_rule_r;
  logic [ENTRY_IDX_W-1:0] plan_entry_r;
  cor_trig_refuse_e trig_reason_r;
  logic span_busy_r;
  logic [SEG_CNT_W-1:0] pinned_r;
  logic [SEG_CNT_W-1:0] token_level_r;
  logic unused_reserved;

  // Decode commands, a write with more than one command bit is ignored
  assign cmd_write = i_wr_valid && (i_wr_offset == INST_CMD);
  assign commit_cmd = cmd_write && (i_wr_data[2:0] == (3'b001 << CMD_COMMIT));
  assign stop_cmd = cmd_write && (i_wr_data[2:0] == (3'b001 << CMD_STOP));
  assign clear_cmd = cmd_write && (i_wr_data[2:0] == (3'b001 << CMD_CLEAR));
  assign busy_refuse = commit_cmd && (req_r || (state_r == INST_FAULTED));
  assign commit_take = commit_cmd && !busy_refuse;
  assign fault_taken = (i_fault || i_plan_fault) && (state_r == INST_RUNNING);
  assign stop_taken = stop_cmd && (state_r == INST_RUNNING);
  assign clear_taken = clear_cmd && (state_r == INST_FAULTED);

  // A mode change restarts a running instance unless it leaves running in the same clock
  assign mode_restart = i_epoch_change && (state_r == INST_RUNNING) && !fault_taken && !stop_taken;

  // A fault or stop while the commit waits turns its result into COMMIT_BUSY
  assign late_busy = void_r || fault_taken || stop_taken;
  assign accept = i_commit_done && i_commit_accept && !late_busy;
  assign refuse = (i_commit_done && !accept) || busy_refuse;

  // Restart a running stream only for a new integration, SK window, memory window or tree plan
  assign restart_change = (pend_cfg_r.nt != target_r.nt) || (pend_cfg_r.nf != target_r.nf) ||
      (pend_cfg_r.sk_code != target_r.sk_code) || (pend_cfg_r.window != target_r.window) ||
      (pend_cfg_r.tree != target_r.tree);
  assign start_now = accept && (state_r != INST_RUNNING);
  assign defer_start = accept && (state_r == INST_RUNNING) && restart_change;

  // Hold the restart until the ring has every sample of the block in progress
  assign next_block = BLOCK_NUM_W'(i_ring_samples[TIME_W-1:BLOCK_LOG2]) +
      BLOCK_NUM_W'(i_ring_samples[BLOCK_LOG2-1:0] != '0);
  assign defer_end = (defer_r || defer_start) && (state_r == INST_RUNNING) && !fault_taken &&
      !stop_taken && (BLOCK_NUM_W'(i_ring_samples[TIME_W-1:BLOCK_LOG2]) >=
      (defer_r ? defer_block_r : next_block));

  // Keep the old stream's integration, SK window, memory window and tree plan until its restart
  always_comb begin
    target_cfg = accept ? pend_cfg_r : target_r;
    if ((defer_start || defer_r) && !defer_end && !mode_restart && !fault_taken && !stop_taken) begin
      target_cfg.nt = cfg_r.nt;
      target_cfg.nf = cfg_r.nf;
      target_cfg.sk_code = cfg_r.sk_code;
      target_cfg.window = cfg_r.window;
      target_cfg.tree = cfg_r.tree;
    end
  end

  // Write the shadow configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_r <= '0;
    end else if (i_wr_valid) begin
      unique case (i_wr_offset)
        INST_NDM: shadow_r.ndm <= i_wr_data[NDM_COUNT_LSB+:NDM_COUNT_W];
        INST_DM0: shadow_r.dm0 <= i_wr_data[DM0_VALUE_LSB+:DM0_VALUE_W];
        INST_DMSTEP: shadow_r.dm_step <= i_wr_data[DMSTEP_VALUE_LSB+:DMSTEP_VALUE_W];
        INST_INTEG: begin
          shadow_r.nt <= i_wr_data[INTEG_NT_LSB+:INTEG_NT_W];
          shadow_r.nf <= i_wr_data[INTEG_NF_LSB+:INTEG_NF_W];
        end
        INST_NORM: begin
          shadow_r.norm_log2 <= i_wr_data[NORM_LOG2_LSB+:NORM_LOG2_W];
          shadow_r.sk_code   <= i_wr_data[NORM_SK_CODE_LSB+:NORM_SK_CODE_W];
          shadow_r.sk_enable <= i_wr_data[NORM_SK_ENABLE_LSB];
          shadow_r.zero_dm   <= i_wr_data[NORM_ZERO_DM_LSB];
        end
        INST_SK_LOW: shadow_r.sk_low <= i_wr_data[SK_BOUND_LSB+:SK_BOUND_W];
        INST_SK_HIGH: shadow_r.sk_high <= i_wr_data[SK_BOUND_LSB+:SK_BOUND_W];
        INST_THRESH: begin
          shadow_r.snr_thresh  <= i_wr_data[THRESH_SNR_LSB+:THRESH_SNR_W];
          shadow_r.dump_thresh <= i_wr_data[THRESH_DUMP_LSB+:THRESH_DUMP_W];
        end
        INST_BOXCAR: begin
          shadow_r.box_shift <= i_wr_data[BOXCAR_SHIFT_LSB+:BOXCAR_SHIFT_W];
          shadow_r.warmup <= i_wr_data[BOXCAR_WARMUP_LSB+:BOXCAR_WARMUP_W];
        end
        INST_SIFT: begin
          shadow_r.dm_tol <= i_wr_data[SIFT_DM_TOL_LSB+:SIFT_DM_TOL_W];
          shadow_r.time_tol <= i_wr_data[SIFT_TIME_TOL_LSB+:SIFT_TIME_TOL_W];
          shadow_r.width_tol <= i_wr_data[SIFT_WIDTH_TOL_LSB+:SIFT_WIDTH_TOL_W];
          shadow_r.block_quota <= i_wr_data[SIFT_QUOTA_LSB+:SIFT_QUOTA_W];
        end
        INST_WIN_BASE_LO: shadow_r.window.base[31:0] <= i_wr_data;
        INST_WIN_BASE_HI: shadow_r.window.base[AXI_ADDR_W-1:32] <= i_wr_data[WIN_HI_LSB+:WIN_HI_W];
        INST_WIN_SIZE_LO: shadow_r.window.size[31:0] <= i_wr_data;
        INST_WIN_SIZE_HI: shadow_r.window.size[AXI_ADDR_W-1:32] <= i_wr_data[WIN_HI_LSB+:WIN_HI_W];
        INST_PIN_QUOTA: shadow_r.pin_quota <= i_wr_data[PIN_QUOTA_VALUE_LSB+:PIN_QUOTA_VALUE_W];
        INST_TOKEN: begin
          shadow_r.token_rate  <= i_wr_data[TOKEN_RATE_LSB+:TOKEN_RATE_W];
          shadow_r.token_depth <= i_wr_data[TOKEN_DEPTH_LSB+:TOKEN_DEPTH_W];
        end
        INST_DUMP_SPAN: begin
          shadow_r.dump_pre  <= i_wr_data[DUMP_SPAN_PRE_LSB+:DUMP_SPAN_PRE_W];
          shadow_r.dump_post <= i_wr_data[DUMP_SPAN_POST_LSB+:DUMP_SPAN_POST_W];
        end
        INST_TREE_MODE: begin
          shadow_r.tree.tree  <= i_wr_data[TREE_MODE_ENABLE_LSB];
          shadow_r.tree.chans <= i_wr_data[TREE_MODE_CHANS_LSB+:TREE_MODE_CHANS_W];
        end
        INST_TREE_ENTRIES:
        shadow_r.tree.entries <= i_wr_data[TREE_ENTRIES_COUNT_LSB+:TREE_ENTRIES_COUNT_W];
        INST_TREE_PLAN:
        shadow_r.tree.plan_offset <= i_wr_data[TREE_PLAN_OFFSET_LSB+:TREE_PLAN_OFFSET_W];
        INST_TREE_STATE:
        shadow_r.tree.state_offset <= i_wr_data[TREE_STATE_OFFSET_LSB+:TREE_STATE_OFFSET_W];
        default: ;
      endcase
    end
  end

  // Capture, decide and apply commits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_r <= 1'b0;
      void_r <= 1'b0;
      result_r <= COMMIT_OK;
      pend_cfg_r <= '0;
      cfg_r <= '0;
      target_r <= '0;
      load_r <= '0;
      defer_r <= 1'b0;
      defer_block_r <= '0;
    end else begin
      if (i_commit_done) begin
        req_r <= 1'b0;
      end else if (commit_take) begin
        req_r <= 1'b1;
      end

      if (commit_take) begin
        void_r <= 1'b0;
      end else if (req_r && (fault_taken || stop_taken)) begin
        void_r <= 1'b1;
      end

      if (commit_take) begin
        pend_cfg_r <= shadow_r;
      end

      if (i_commit_done) begin
        result_r <= late_busy ? COMMIT_BUSY : i_commit_result;
      end else if (busy_refuse) begin
        result_r <= COMMIT_BUSY;
      end

      if (accept) begin
        target_r <= pend_cfg_r;
        load_r   <= i_commit_load;
      end
      cfg_r <= target_cfg;

      if (defer_end || mode_restart || fault_taken || stop_taken) begin
        defer_r <= 1'b0;
      end else if (defer_start) begin
        defer_r <= 1'b1;
        defer_block_r <= next_block;
      end
    end
  end

  // Move between idle, running and faulted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r   <= INST_IDLE;
      cause_r   <= FAULT_NONE;
      restart_r <= 1'b0;
    end else begin
      restart_r <= start_now || defer_end || mode_restart;
      if (accept) begin
        state_r <= INST_RUNNING;
      end else if (fault_taken) begin
        state_r <= INST_FAULTED;
      end else if (stop_taken || clear_taken) begin
        state_r <= INST_IDLE;
      end

      if (fault_taken) begin
        cause_r <= i_fault ? i_fault_cause : FAULT_PLAN;
      end else if (clear_taken) begin
        cause_r <= FAULT_NONE;
      end
    end
  end

  // Record the entry and rule of a plan fault that faults the instance. A
  // memory fault in the same clock is ranked first and leaves the record as it was.
  assign plan_fault_taken = fault_taken && !i_fault;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_rule_r  <= PLAN_OK;
      plan_entry_r <= '0;
    end else if (plan_fault_taken) begin
      plan_rule_r  <= i_plan_rule;
      plan_entry_r <= i_plan_entry;
    end
  end

  // Capture the queue head and stream start for the read path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_frame_r <= '0;
      cand_level_r  <= '0;
      cand_head_r   <= '0;
    end else begin
      start_frame_r <= i_start_frame;
      cand_level_r  <= i_cand_level;
      cand_head_r   <= i_cand_head;
    end
  end

  // Keep the last refusal reason and sample the trigger status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_reason_r <= TRIG_OK;
      span_busy_r   <= 1'b0;
      pinned_r      <= '0;
      token_level_r <= '0;
    end else begin
      if (i_trig_refused_event) begin
        trig_reason_r <= i_trig_refuse_reason;
      end
      span_busy_r   <= i_span_busy;
      pinned_r      <= i_pinned;
      token_level_r <= i_token_level;
    end
  end

  // Ignore the reserved record bits, which read as zero
  assign unused_reserved = ^{cand_head_r.reserved_hi, cand_head_r.reserved_lo};

  // Pop the head, ignoring a pop of a queue that reads empty
  assign pop_cmd = i_wr_valid && (i_wr_offset == INST_CAND_POP) && i_wr_data[CAND_POP_HEAD_LSB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_r <= 1'b0;
    end else begin
      pop_r <= pop_cmd && (cand_level_r != '0);
    end
  end

  // Count search events
  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_excised_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_excise_event),
      .o_count(excised_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_quota_drop_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_quota_drop_event),
      .o_count(quota_drop_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_queue_drop_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_queue_drop_event),
      .o_count(queue_drop_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_trig_refused_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_trig_refused_event),
      .o_count(trig_refused_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_block_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_block_done),
      .o_count(block_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_dump_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_dump_event),
      .o_count(dump_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_sk_flag_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_sk_flag_event),
      .o_count(sk_flag_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W),
      .INC_W  (SAT_INC_W)
  ) u_tree_sat_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_tree_sat_count),
      .o_count(tree_sat_count)
  );

  // Set interrupt status. A new event wins over a clear in the same clock.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CAND] = i_cand_event;
    irq_set[IRQ_QUEUE_DROP] = i_queue_drop_event;
    irq_set[IRQ_FAULT] = fault_taken;
    irq_set[IRQ_COMMIT_DONE] = accept;
    irq_set[IRQ_COMMIT_REFUSED] = refuse;
    irq_set[IRQ_DUMP_DONE] = i_dump_done_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      if (i_wr_valid && (i_wr_offset == INST_IRQ_STATUS)) begin
        irq_status_r <= (irq_status_r & ~i_wr_data[INST_IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      if (i_wr_valid && (i_wr_offset == INST_IRQ_ENABLE)) begin
        irq_enable_r <= i_wr_data[INST_IRQ_W-1:0];
      end
    end
  end

  // Select read data
  always_comb begin
    o_rd_data = '0;
    unique case (i_rd_offset)
      INST_STATE: begin
        o_rd_data[STATE_CODE_LSB+:STATE_CODE_W] = state_r;
        o_rd_data[STATE_FAULT_LSB+:STATE_FAULT_W] = cause_r;
        o_rd_data[STATE_RESULT_LSB+:STATE_RESULT_W] = result_r;
        o_rd_data[STATE_PENDING_LSB] = req_r;
      end
      INST_NDM: o_rd_data[NDM_COUNT_LSB+:NDM_COUNT_W] = shadow_r.ndm;
      INST_DM0: o_rd_data[DM0_VALUE_LSB+:DM0_VALUE_W] = shadow_r.dm0;
      INST_DMSTEP: o_rd_data[DMSTEP_VALUE_LSB+:DMSTEP_VALUE_W] = shadow_r.dm_step;
      INST_INTEG: begin
        o_rd_data[INTEG_NT_LSB+:INTEG_NT_W] = shadow_r.nt;
        o_rd_data[INTEG_NF_LSB+:INTEG_NF_W] = shadow_r.nf;
      end
      INST_NORM: begin
        o_rd_data[NORM_LOG2_LSB+:NORM_LOG2_W] = shadow_r.norm_log2;
        o_rd_data[NORM_SK_CODE_LSB+:NORM_SK_CODE_W] = shadow_r.sk_code;
        o_rd_data[NORM_SK_ENABLE_LSB] = shadow_r.sk_enable;
        o_rd_data[NORM_ZERO_DM_LSB] = shadow_r.zero_dm;
      end
      INST_SK_LOW: o_rd_data[SK_BOUND_LSB+:SK_BOUND_W] = shadow_r.sk_low;
      INST_SK_HIGH: o_rd_data[SK_BOUND_LSB+:SK_BOUND_W] = shadow_r.sk_high;
      INST_THRESH: begin
        o_rd_data[THRESH_SNR_LSB+:THRESH_SNR_W]   = shadow_r.snr_thresh;
        o_rd_data[THRESH_DUMP_LSB+:THRESH_DUMP_W] = shadow_r.dump_thresh;
      end
      INST_BOXCAR: begin
        o_rd_data[BOXCAR_SHIFT_LSB+:BOXCAR_SHIFT_W]   = shadow_r.box_shift;
        o_rd_data[BOXCAR_WARMUP_LSB+:BOXCAR_WARMUP_W] = shadow_r.warmup;
      end
      INST_SIFT: begin
        o_rd_data[SIFT_DM_TOL_LSB+:SIFT_DM_TOL_W] = shadow_r.dm_tol;
        o_rd_data[SIFT_TIME_TOL_LSB+:SIFT_TIME_TOL_W] = shadow_r.time_tol;
        o_rd_data[SIFT_WIDTH_TOL_LSB+:SIFT_WIDTH_TOL_W] = shadow_r.width_tol;
        o_rd_data[SIFT_QUOTA_LSB+:SIFT_QUOTA_W] = shadow_r.block_quota;
      end
      INST_WIN_BASE_LO: o_rd_data = shadow_r.window.base[31:0];
      INST_WIN_BASE_HI: o_rd_data[WIN_HI_LSB+:WIN_HI_W] = shadow_r.window.base[AXI_ADDR_W-1:32];
      INST_WIN_SIZE_LO: o_rd_data = shadow_r.window.size[31:0];
      INST_WIN_SIZE_HI: o_rd_data[WIN_HI_LSB+:WIN_HI_W] = shadow_r.window.size[AXI_ADDR_W-1:32];
      INST_PIN_QUOTA: o_rd_data[PIN_QUOTA_VALUE_LSB+:PIN_QUOTA_VALUE_W] = shadow_r.pin_quota;
      INST_TOKEN: begin
        o_rd_data[TOKEN_RATE_LSB+:TOKEN_RATE_W]   = shadow_r.token_rate;
        o_rd_data[TOKEN_DEPTH_LSB+:TOKEN_DEPTH_W] = shadow_r.token_depth;
      end
      INST_DUMP_SPAN: begin
        o_rd_data[DUMP_SPAN_PRE_LSB+:DUMP_SPAN_PRE_W]   = shadow_r.dump_pre;
        o_rd_data[DUMP_SPAN_POST_LSB+:DUMP_SPAN_POST_W] = shadow_r.dump_post;
      end
      INST_LOAD: o_rd_data = load_r;
      INST_START_FRAME: o_rd_data = start_frame_r;
      INST_CAND_LEVEL: o_rd_data[CAND_LEVEL_VALUE_LSB+:CAND_LEVEL_VALUE_W] = cand_level_r;
      INST_CAND_HEAD0: o_rd_data = cand_head_r.sample[31:0];
      INST_CAND_HEAD1:
      o_rd_data[CAND_HEAD1_TIME_LSB+:CAND_HEAD1_TIME_W] = cand_head_r.sample[CAND_TIME_W-1:32];
      INST_CAND_HEAD2: begin
        o_rd_data[CAND_HEAD2_DM_LSB+:CAND_HEAD2_DM_W] = cand_head_r.dm;
        o_rd_data[CAND_HEAD2_WIDTH_LSB+:CAND_HEAD2_WIDTH_W] = cand_head_r.width_log2;
        o_rd_data[CAND_HEAD2_SNR_LSB+:CAND_HEAD2_SNR_W] = cand_head_r.snr;
      end
      INST_CAND_HEAD3: begin
        o_rd_data[CAND_HEAD3_PEAKS_LSB+:CAND_HEAD3_PEAKS_W]   = cand_head_r.peaks;
        o_rd_data[CAND_HEAD3_EXTENT_LSB+:CAND_HEAD3_EXTENT_W] = cand_head_r.dm_extent;
      end
      INST_EXCISED_COUNT: o_rd_data = excised_count;
      INST_QUOTA_DROP_COUNT: o_rd_data = quota_drop_count;
      INST_QUEUE_DROP_COUNT: o_rd_data = queue_drop_count;
      INST_TRIG_REFUSED_COUNT: o_rd_data = trig_refused_count;
      INST_BLOCK_COUNT: o_rd_data = block_count;
      INST_DUMP_COUNT: o_rd_data = dump_count;
      INST_TRIG_STATUS: begin
        o_rd_data[TRIG_STATUS_REASON_LSB+:TRIG_STATUS_REASON_W] = trig_reason_r;
        o_rd_data[TRIG_STATUS_HELD_LSB] = span_busy_r;
        o_rd_data[TRIG_STATUS_PINNED_LSB+:TRIG_STATUS_PINNED_W] = pinned_r;
      end
      INST_TOKEN_LEVEL: o_rd_data[TOKEN_LEVEL_VALUE_LSB+:TOKEN_LEVEL_VALUE_W] = token_level_r;
      INST_SK_FLAG_COUNT: o_rd_data = sk_flag_count;
      INST_TREE_SAT_COUNT: o_rd_data = tree_sat_count;
      INST_TREE_MODE: begin
        o_rd_data[TREE_MODE_ENABLE_LSB] = shadow_r.tree.tree;
        o_rd_data[TREE_MODE_CHANS_LSB+:TREE_MODE_CHANS_W] = shadow_r.tree.chans;
      end
      INST_TREE_ENTRIES:
      o_rd_data[TREE_ENTRIES_COUNT_LSB+:TREE_ENTRIES_COUNT_W] = shadow_r.tree.entries;
      INST_TREE_PLAN:
      o_rd_data[TREE_PLAN_OFFSET_LSB+:TREE_PLAN_OFFSET_W] = shadow_r.tree.plan_offset;
      INST_TREE_STATE:
      o_rd_data[TREE_STATE_OFFSET_LSB+:TREE_STATE_OFFSET_W] = shadow_r.tree.state_offset;
      INST_TREE_FAULT: begin
        o_rd_data[TREE_FAULT_ENTRY_LSB+:TREE_FAULT_ENTRY_W] = plan_entry_r;
        o_rd_data[TREE_FAULT_RULE_LSB+:TREE_FAULT_RULE_W]   = plan_rule_r;
      end
      INST_IRQ_STATUS: o_rd_data[INST_IRQ_W-1:0] = irq_status_r;
      INST_IRQ_ENABLE: o_rd_data[INST_IRQ_W-1:0] = irq_enable_r;
      default: ;
    endcase
  end

  assign o_commit_push = commit_take;
  assign o_shadow = pend_cfg_r;
  assign o_load = load_r;
  assign o_cfg = cfg_r;
  assign o_held = target_r;
  assign o_state = state_r;
  assign o_restart = restart_r;
  assign o_cand_pop = pop_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  // Captured values never change under a pending commit
  a_capture_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_r && $past(
      req_r
  ) |-> $stable(
      pend_cfg_r
  ));

  // A result only for a pending request
  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) i_commit_done |-> req_r);

  // A start from idle or faulted restarts at once
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start_now |=> o_restart && (state_r == INST_RUNNING));

  // Restart fields change only at a restart or outside a running stream
  a_restart_fields :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == INST_RUNNING) && $past(
      state_r == INST_RUNNING
  ) && !o_restart |-> $stable(
      {cfg_r.nt, cfg_r.nf, cfg_r.sk_code, cfg_r.window, cfg_r.tree}
  ));

  // The held configuration differs from the one in force only while a restart waits
  a_held_deferred :
  assert property (@(posedge clk) disable iff (!rst_n) !defer_r |-> {
      cfg_r.nt, cfg_r.nf, cfg_r.sk_code, cfg_r.window, cfg_r.tree
  } == {
      target_r.nt, target_r.nf, target_r.sk_code, target_r.window, target_r.tree
  });

  // A deferred restart leaves nothing behind once the stream restarts
  a_defer_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) o_restart |-> !defer_r);

  // A faulted instance leaves only through clear fault or stays
  a_faulted_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (state_r == INST_FAULTED) && !clear_cmd |=> state_r == INST_FAULTED);

  // Restart only into a running stream
  a_restart_running :
  assert property (@(posedge clk) disable iff (!rst_n) o_restart |-> state_r == INST_RUNNING);

  // A mode change restarts every instance that stays running
  a_mode_restart :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && mode_restart |=> o_restart);

  // A pop leaves only for a queue that showed a candidate
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) o_cand_pop |-> $past(cand_level_r) != '0);

  // A plan fault is recorded only as the cause of the fault it raises
  a_plan_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && plan_fault_taken |=> (cause_r == FAULT_PLAN) && (plan_rule_r == $past(
      i_plan_rule
  )) && (plan_entry_r == $past(
      i_plan_entry
  )));

  // The plan cause never wins over a memory fault of the same clock
  a_plan_rank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fault_taken && i_fault |=> (cause_r == $past(
      i_fault_cause
  )) && $stable(
      {plan_rule_r, plan_entry_r}
  ));

  // A plan fault names a rule
  a_plan_rule :
  assert property (@(posedge clk) disable iff (!rst_n) i_plan_fault |-> i_plan_rule != PLAN_OK);

  // Known state encoding
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r inside {INST_IDLE, INST_RUNNING, INST_FAULTED});
`endif

endmodule
