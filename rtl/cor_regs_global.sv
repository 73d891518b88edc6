// Global registers and channelizer and ring sequencing

module cor_regs_global
  import cor_pkg::*;
  import cor_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, already decoded to the global registers
    input logic i_wr_valid,
    input logic [AXIL_ADDR_W-1:0] i_wr_word,
    input logic [AXIL_DATA_W-1:0] i_wr_data,
    output logic o_wr_hold,
    input logic [AXIL_ADDR_W-1:0] i_rd_word,
    output logic [AXIL_DATA_W-1:0] o_rd_data,

    // Channelizer mode
    output cor_chan_cfg_t o_chan_shadow,
    output logic o_chan_commit,
    input logic i_chan_commit_done,
    input logic i_chan_pending,
    input cor_chan_active_t i_chan_active,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic i_invalid_active,
    output logic o_epoch_change,

    // Table load ports
    output logic o_coef_wr_valid,
    output logic [COEF_ADDR_W-1:0] o_coef_wr_addr,
    output logic [COEF_W-1:0] o_coef_wr_data,
    output cor_mode_e o_coef_wr_mode,
    output logic o_gain_wr_valid,
    output logic [CHAN_W-1:0] o_gain_wr_addr,
    output logic [GAIN_W-1:0] o_gain_wr_data,
    output logic o_delay_wr_valid,
    output logic [CHAN_W-1:0] o_delay_wr_addr,
    output logic [UFRAC_W-1:0] o_delay_wr_data,
    input logic i_delay_hold,

    // Channelizer events
    input logic i_gap_event,
    input logic [ADC_COUNT_W-1:0] i_gap_exp,
    input logic [ADC_COUNT_W-1:0] i_gap_seen,
    input logic i_onepol_event,
    input logic [SAT_EVENT_W-1:0] i_pfb_sat_count,
    input logic i_frame_event,
    input logic [NUM_SAT_STAGES-1:0] i_fft_sat_stage,
    input logic [SAT_EVENT_W-1:0] i_req_sat_count,
    input logic i_frame_drop_event,
    input logic i_ring_drop_event,
    input logic i_ring_fault,

    // Voltage ring
    output cor_window_t o_ring_window,
    output logic [SEG_LOG2_W-1:0] o_ring_seg_log2,
    output logic [SEG_CNT_W-1:0] o_ring_nseg,
    output logic o_ring_enable,
    input logic i_ring_running,
    input logic [SEG_W-1:0] i_ring_segment,
    input logic [SLOT_SEQ_W-1:0] i_ring_slot,

    // Admission of mode and ring requests
    output logic o_chan_take,
    output logic o_ring_take,
    output cor_mode_e o_chan_mode,
    output cor_mode_e o_chan_new_mode,
    input logic i_chan_done,
    input logic i_ring_done,
    input logic i_admit_accept,
    input cor_commit_e i_admit_result,

    // Interrupt
    output logic o_irq_global
);

  localparam int COUNT_W = 32;
  localparam int RING_BASE_LSB = 16;
  localparam int RING_BASE_W = AXI_ADDR_W - RING_BASE_LSB;

  // Channelizer shadow and commit
  cor_chan_cfg_t chan_shadow_r;
  cor_chan_cfg_t chan_pend_cfg_r;
  cor_chan_cfg_t chan_cfg_r;
  logic chan_commit_r;
  logic chan_req_r;
  logic chan_pend_r;
  logic active_wait_r;
  logic chan_later_r;
  logic chan_refused_r;
  cor_commit_e chan_reason_r;
  logic chan_busy;
  logic chan_busy_refuse;
  logic chan_take;
  logic ring_take;
  logic table_hold;

  // Table load ports
  logic [COEF_ADDR_W-1:0] coef_addr_r;
  logic [CHAN_W-1:0] gain_addr_r;
  logic [CHAN_W-1:0] delay_addr_r;
  logic coef_valid_r;
  logic [COEF_ADDR_W-1:0] coef_wr_addr_r;
  logic [COEF_W-1:0] coef_data_r;
  logic gain_valid_r;
  logic [CHAN_W-1:0] gain_wr_addr_r;
  logic [GAIN_W-1:0] gain_data_r;
  logic delay_valid_r;
  logic [CHAN_W-1:0] delay_wr_addr_r;
  logic [UFRAC_W-1:0] delay_data_r;

  // Ring configuration
  logic [RING_BASE_W-1:0] ring_base_r;
  logic [SEG_LOG2_W-1:0] ring_seg_log2_r;
  logic [SEG_CNT_W-1:0] ring_nseg_r;
  logic [AXI_ADDR_W-1:0] ring_size_r;
  logic ring_enable_r;
  logic ring_req_r;
  logic ring_refused_r;
  logic ring_writable;

  // Status, logs and interrupts
  logic [AXIL_DATA_W-1:0] scratch_r;
  logic [ADC_COUNT_W-1:0] gap_exp_r;
  logic [ADC_COUNT_W-1:0] gap_seen_r;
  logic [NUM_SAT_STAGES-1:0] fft_sat_r;
  logic [GLOBAL_IRQ_W-1:0] irq_status_r;
  logic [GLOBAL_IRQ_W-1:0] irq_enable_r;
  logic [GLOBAL_IRQ_W-1:0] irq_set;
  logic [COUNT_W-1:0] gap_count;
  logic [COUNT_W-1:0] onepol_count;
  logic [COUNT_W-1:0] pfb_sat_count;
  logic [COUNT_W-1:0] req_sat_count;
  logic [COUNT_W-1:0] frame_drop_count;
  logic [COUNT_W-1:0] frame_count;
  logic [COUNT_W-1:0] ring_drop_count;

  // Mode change
  logic [EPOCH_W-1:0] epoch_r;
  logic epoch_change;

  // Ignore the active fields that no register shows
  logic unused_active;
  assign unused_active = ^{
    i_chan_active.fft_scale[FFT_SCALE_W-1:CHAN_SCALE_R3_W],
    i_chan_active.pfb_shift,
    i_chan_active.req_shift
  };

  // Hold writes that would disturb a commit in progress
  assign chan_busy = chan_pend_r || i_chan_pending;
  assign table_hold = chan_req_r || chan_busy;
  always_comb begin
    o_wr_hold = 1'b0;
    unique case (i_wr_word)
      REG_COEF_DATA: o_wr_hold = table_hold;
      REG_GAIN_DATA: o_wr_hold = table_hold || active_wait_r;
      REG_DELAY_DATA: o_wr_hold = table_hold || active_wait_r || i_delay_hold;
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SEG, REG_RING_CTRL: o_wr_hold = ring_req_r;
      default: ;
    endcase
  end

  // Detect an epoch change, which restarts the running instances
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_r <= '0;
    end else begin
      epoch_r <= i_epoch;
    end
  end

  assign epoch_change = (i_epoch != epoch_r);

  // Gain and delay banks swap only when the first new-mode frame starts, so
  // writes to them wait from the mode change until the epoch moves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_wait_r <= 1'b0;
    end else if (epoch_change) begin
      active_wait_r <= 1'b0;
    end else if (i_chan_commit_done) begin
      active_wait_r <= 1'b1;
    end
  end

  // Store scratch and channelizer shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scratch_r <= '0;
      chan_shadow_r <= '0;
    end else if (i_wr_valid) begin
      unique case (i_wr_word)
        REG_SCRATCH: scratch_r <= i_wr_data;
        REG_CHAN_MODE: begin
          chan_shadow_r.mode <= cor_mode_e'(i_wr_data[CHAN_MODE_SIZE_LSB+:CHAN_MODE_SIZE_W]);
          chan_shadow_r.swap_coef <= i_wr_data[CHAN_MODE_SWAP_COEF_LSB];
          chan_shadow_r.swap_gain <= i_wr_data[CHAN_MODE_SWAP_GAIN_LSB];
          chan_shadow_r.swap_delay <= i_wr_data[CHAN_MODE_SWAP_DELAY_LSB];
        end
        REG_CHAN_SCALE: begin
          chan_shadow_r.fft_scale <= i_wr_data[CHAN_SCALE_R3_LSB+:FFT_SCALE_W];
        end
        REG_CHAN_SHIFT: begin
          chan_shadow_r.pfb_shift <= i_wr_data[CHAN_SHIFT_PFB_LSB+:CHAN_SHIFT_PFB_W];
          chan_shadow_r.req_shift <= i_wr_data[CHAN_SHIFT_REQ_LSB+:CHAN_SHIFT_REQ_W];
        end
        default: ;
      endcase
    end
  end

  // Queue, decide and pulse the mode commit, refused as busy until the last one reaches the epoch
  assign chan_busy_refuse = i_wr_valid && (i_wr_word == REG_CHAN_COMMIT) &&
      i_wr_data[CHAN_COMMIT_GO_LSB] && (chan_req_r || chan_busy || active_wait_r);
  assign chan_take = i_wr_valid && (i_wr_word == REG_CHAN_COMMIT) && i_wr_data[CHAN_COMMIT_GO_LSB] &&
      !chan_busy_refuse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_pend_cfg_r <= '0;
      chan_cfg_r <= '0;
      chan_commit_r <= 1'b0;
      chan_req_r <= 1'b0;
      chan_pend_r <= 1'b0;
      chan_refused_r <= 1'b0;
      chan_reason_r <= COMMIT_OK;
      chan_later_r <= 1'b0;
    end else begin
      chan_commit_r <= i_chan_done && i_admit_accept;
      if (i_chan_done) begin
        chan_req_r <= 1'b0;
      end else if (chan_take) begin
        chan_req_r <= 1'b1;
      end

      if (chan_take) begin
        chan_pend_cfg_r <= chan_shadow_r;
      end

      if (i_chan_done && i_admit_accept) begin
        chan_cfg_r  <= chan_pend_cfg_r;
        chan_pend_r <= 1'b1;
      end else if (i_chan_commit_done) begin
        chan_pend_r <= 1'b0;
      end

      // A commit refused as busy is later in bus order than the one being
      // checked, so its result stays in the status when that check ends.
      if (chan_busy_refuse) begin
        chan_refused_r <= 1'b1;
        chan_reason_r  <= COMMIT_BUSY;
      end else if (i_chan_done && !chan_later_r) begin
        chan_refused_r <= !i_admit_accept;
        chan_reason_r  <= i_admit_result;
      end

      if (i_chan_done) begin
        chan_later_r <= 1'b0;
      end else if (chan_busy_refuse && chan_req_r) begin
        chan_later_r <= 1'b1;
      end
    end
  end

  // Store table data and advance the address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_addr_r   <= '0;
      gain_addr_r   <= '0;
      delay_addr_r  <= '0;
      coef_valid_r  <= 1'b0;
      gain_valid_r  <= 1'b0;
      delay_valid_r <= 1'b0;
    end else begin
      coef_valid_r  <= i_wr_valid && (i_wr_word == REG_COEF_DATA);
      gain_valid_r  <= i_wr_valid && (i_wr_word == REG_GAIN_DATA);
      delay_valid_r <= i_wr_valid && (i_wr_word == REG_DELAY_DATA);
      if (i_wr_valid) begin
        unique case (i_wr_word)
          REG_COEF_ADDR: coef_addr_r <= i_wr_data[COEF_INDEX_LSB+:COEF_INDEX_W];
          REG_COEF_DATA: coef_addr_r <= coef_addr_r + 1'b1;
          REG_GAIN_ADDR: gain_addr_r <= i_wr_data[GAIN_INDEX_LSB+:GAIN_INDEX_W];
          REG_GAIN_DATA: gain_addr_r <= gain_addr_r + 1'b1;
          REG_DELAY_ADDR: delay_addr_r <= i_wr_data[DELAY_INDEX_LSB+:DELAY_INDEX_W];
          REG_DELAY_DATA: delay_addr_r <= delay_addr_r + 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    coef_wr_addr_r <= coef_addr_r;
    coef_data_r <= i_wr_data[COEF_VALUE_LSB+:COEF_VALUE_W];
    gain_wr_addr_r <= gain_addr_r;
    gain_data_r <= i_wr_data[GAIN_VALUE_LSB+:GAIN_VALUE_W];
    delay_wr_addr_r <= delay_addr_r;
    delay_data_r <= i_wr_data[DELAY_VALUE_LSB+:DELAY_VALUE_W];
  end

  // Write ring configuration only while stopped
  assign ring_writable = !ring_enable_r && !i_ring_running;
  assign ring_take = i_wr_valid && (i_wr_word == REG_RING_CTRL) && i_wr_data[RING_CTRL_ENABLE_LSB] &&
      !ring_enable_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base_r <= '0;
      ring_seg_log2_r <= '0;
      ring_nseg_r <= '0;
      ring_enable_r <= 1'b0;
      ring_req_r <= 1'b0;
      ring_refused_r <= 1'b0;
    end else begin
      if (i_wr_valid && ring_writable) begin
        unique case (i_wr_word)
          REG_RING_BASE_LO:
          ring_base_r[RING_BASE_LO_ADDR_W-1:0] <=
              i_wr_data[RING_BASE_LO_ADDR_LSB+:RING_BASE_LO_ADDR_W];
          REG_RING_BASE_HI:
          ring_base_r[RING_BASE_W-1:RING_BASE_LO_ADDR_W] <=
              i_wr_data[RING_BASE_HI_ADDR_LSB+:RING_BASE_HI_ADDR_W];
          REG_RING_SEG: begin
            ring_seg_log2_r <= i_wr_data[RING_SEG_LOG2_LSB+:RING_SEG_LOG2_W];
            ring_nseg_r <= i_wr_data[RING_SEG_NSEG_LSB+:RING_SEG_NSEG_W];
          end
          default: ;
        endcase
      end

      if (i_ring_done) begin
        ring_req_r <= 1'b0;
        ring_enable_r <= i_admit_accept;
        ring_refused_r <= !i_admit_accept;
      end else if (i_wr_valid && (i_wr_word == REG_RING_CTRL)) begin
        if (!i_wr_data[RING_CTRL_ENABLE_LSB]) begin
          ring_enable_r <= 1'b0;
        end else if (ring_take) begin
          ring_req_r <= 1'b1;
          ring_refused_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ring_size_r <= AXI_ADDR_W'(ring_nseg_r) << ring_seg_log2_r;
  end

  // Count events
  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_gap_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_gap_event),
      .o_count(gap_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_onepol_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_onepol_event),
      .o_count(onepol_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W),
      .INC_W  (SAT_EVENT_W)
  ) u_pfb_sat_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_pfb_sat_count),
      .o_count(pfb_sat_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W),
      .INC_W  (SAT_EVENT_W)
  ) u_req_sat_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_req_sat_count),
      .o_count(req_sat_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_frame_drop_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_frame_drop_event),
      .o_count(frame_drop_count)
  );

  // Let the frame count wrap because it is the low word of the frame number
  cor_regs_counter #(
      .COUNT_W (COUNT_W),
      .SATURATE(1'b0)
  ) u_frame_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_frame_event),
      .o_count(frame_count)
  );

  cor_regs_counter #(
      .COUNT_W(COUNT_W)
  ) u_ring_drop_count (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(i_ring_drop_event),
      .o_count(ring_drop_count)
  );

  // Log the last gap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_exp_r  <= '0;
      gap_seen_r <= '0;
    end else if (i_gap_event) begin
      gap_exp_r  <= i_gap_exp;
      gap_seen_r <= i_gap_seen;
    end
  end

  // Set sticky flags and interrupts. A new event wins over a clear in the same clock.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_GAP] = i_gap_event;
    irq_set[IRQ_ONEPOL] = i_onepol_event;
    irq_set[IRQ_FFT_SAT] = |i_fft_sat_stage;
    irq_set[IRQ_FRAME_DROP] = i_frame_drop_event;
    irq_set[IRQ_RING_FAULT] = i_ring_fault;
    irq_set[IRQ_CHAN_DONE] = i_chan_commit_done;
    irq_set[IRQ_CHAN_REFUSED] = (i_chan_done && !i_admit_accept) || chan_busy_refuse;
    irq_set[IRQ_RING_DROP] = i_ring_drop_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_sat_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      if (i_wr_valid && (i_wr_word == REG_FFT_SAT_FLAGS)) begin
        fft_sat_r <= (fft_sat_r & ~i_wr_data[NUM_SAT_STAGES-1:0]) | i_fft_sat_stage;
      end else begin
        fft_sat_r <= fft_sat_r | i_fft_sat_stage;
      end
      if (i_wr_valid && (i_wr_word == REG_IRQ_STATUS)) begin
        irq_status_r <= (irq_status_r & ~i_wr_data[GLOBAL_IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      if (i_wr_valid && (i_wr_word == REG_IRQ_ENABLE)) begin
        irq_enable_r <= i_wr_data[GLOBAL_IRQ_W-1:0];
      end
    end
  end

  // Select read data
  always_comb begin
    o_rd_data = '0;
    unique case (i_rd_word)
      REG_ID: o_rd_data = ID_VALUE;
      REG_VERSION: o_rd_data = VERSION_VALUE;
      REG_CAPS: begin
        o_rd_data[CAPS_CHAN_LOG2_LSB+:CAPS_CHAN_LOG2_W] = CAPS_CHAN_LOG2_W'($clog2(MAX_CHANNELS));
        o_rd_data[CAPS_INST_LSB+:CAPS_INST_W] = CAPS_INST_W'(NUM_INST);
        o_rd_data[CAPS_LANES_LSB+:CAPS_LANES_W] = CAPS_LANES_W'(NUM_LANES);
        o_rd_data[CAPS_SEGMENTS_LSB+:CAPS_SEGMENTS_W] = CAPS_SEGMENTS_W'(MAX_SEGMENTS);
      end
      REG_SCRATCH: o_rd_data = scratch_r;
      REG_CHAN_MODE: begin
        o_rd_data[CHAN_MODE_SIZE_LSB+:CHAN_MODE_SIZE_W] = chan_shadow_r.mode;
        o_rd_data[CHAN_MODE_SWAP_COEF_LSB] = chan_shadow_r.swap_coef;
        o_rd_data[CHAN_MODE_SWAP_GAIN_LSB] = chan_shadow_r.swap_gain;
        o_rd_data[CHAN_MODE_SWAP_DELAY_LSB] = chan_shadow_r.swap_delay;
      end
      REG_CHAN_SCALE: o_rd_data[CHAN_SCALE_R3_LSB+:FFT_SCALE_W] = chan_shadow_r.fft_scale;
      REG_CHAN_SHIFT: begin
        o_rd_data[CHAN_SHIFT_PFB_LSB+:CHAN_SHIFT_PFB_W] = chan_shadow_r.pfb_shift;
        o_rd_data[CHAN_SHIFT_REQ_LSB+:CHAN_SHIFT_REQ_W] = chan_shadow_r.req_shift;
      end
      REG_CHAN_STATUS: begin
        o_rd_data[CHAN_STATUS_PENDING] = table_hold;
        o_rd_data[CHAN_STATUS_REFUSED] = chan_refused_r;
        o_rd_data[CHAN_STATUS_INVALID] = i_invalid_active;
        o_rd_data[CHAN_STATUS_REASON_LSB+:CHAN_STATUS_REASON_W] = chan_reason_r;
        o_rd_data[CHAN_STATUS_EPOCH_LSB+:CHAN_STATUS_EPOCH_W] = i_epoch;
      end
      REG_CHAN_ACTIVE: begin
        o_rd_data[CHAN_ACTIVE_SIZE_LSB+:CHAN_ACTIVE_SIZE_W] = i_chan_active.mode;
        o_rd_data[CHAN_ACTIVE_COEF_BANK_LSB] = i_chan_active.coef_bank;
        o_rd_data[CHAN_ACTIVE_GAIN_BANK_LSB] = i_chan_active.gain_bank;
        o_rd_data[CHAN_ACTIVE_DELAY_BANK_LSB] = i_chan_active.delay_bank;
        o_rd_data[CHAN_ACTIVE_R3_LSB+:CHAN_ACTIVE_R3_W] =
            i_chan_active.fft_scale[CHAN_SCALE_R3_LSB+:CHAN_SCALE_R3_W];
      end
      REG_COEF_ADDR: o_rd_data[COEF_INDEX_LSB+:COEF_INDEX_W] = coef_addr_r;
      REG_GAIN_ADDR: o_rd_data[GAIN_INDEX_LSB+:GAIN_INDEX_W] = gain_addr_r;
      REG_DELAY_ADDR: o_rd_data[DELAY_INDEX_LSB+:DELAY_INDEX_W] = delay_addr_r;
      REG_RING_BASE_LO:
      o_rd_data[RING_BASE_LO_ADDR_LSB+:RING_BASE_LO_ADDR_W] = ring_base_r[RING_BASE_LO_ADDR_W-1:0];
      REG_RING_BASE_HI:
      o_rd_data[RING_BASE_HI_ADDR_LSB+:RING_BASE_HI_ADDR_W] =
          ring_base_r[RING_BASE_W-1:RING_BASE_LO_ADDR_W];
      REG_RING_SEG: begin
        o_rd_data[RING_SEG_LOG2_LSB+:RING_SEG_LOG2_W] = ring_seg_log2_r;
        o_rd_data[RING_SEG_NSEG_LSB+:RING_SEG_NSEG_W] = ring_nseg_r;
      end
      REG_RING_CTRL: o_rd_data[RING_CTRL_ENABLE_LSB] = ring_enable_r;
      REG_RING_STATUS: begin
        o_rd_data[RING_STATUS_RUNNING_LSB] = i_ring_running;
        o_rd_data[RING_STATUS_REFUSED_LSB] = ring_refused_r;
        o_rd_data[RING_STATUS_FAULT_LSB] = i_ring_fault;
        o_rd_data[RING_STATUS_SEGMENT_LSB+:RING_STATUS_SEGMENT_W] = i_ring_segment;
      end
      REG_RING_SLOT: o_rd_data = i_ring_slot;
      REG_GAP_COUNT: o_rd_data = gap_count;
      REG_ONEPOL_COUNT: o_rd_data = onepol_count;
      REG_GAP_EXP_LO: o_rd_data = gap_exp_r[31:0];
      REG_GAP_EXP_HI: o_rd_data = gap_exp_r[63:32];
      REG_GAP_SEEN_LO: o_rd_data = gap_seen_r[31:0];
      REG_GAP_SEEN_HI: o_rd_data = gap_seen_r[63:32];
      REG_PFB_SAT_COUNT: o_rd_data = pfb_sat_count;
      REG_FFT_SAT_FLAGS: o_rd_data[NUM_SAT_STAGES-1:0] = fft_sat_r;
      REG_REQ_SAT_COUNT: o_rd_data = req_sat_count;
      REG_FRAME_DROP_COUNT: o_rd_data = frame_drop_count;
      REG_FRAME_COUNT: o_rd_data = frame_count;
      REG_RING_DROP_COUNT: o_rd_data = ring_drop_count;
      REG_IRQ_STATUS: o_rd_data[GLOBAL_IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE: o_rd_data[GLOBAL_IRQ_W-1:0] = irq_enable_r;
      default: ;
    endcase
  end

  // Outputs
  assign o_chan_shadow = chan_cfg_r;
  assign o_chan_commit = chan_commit_r;
  assign o_coef_wr_valid = coef_valid_r;
  assign o_coef_wr_addr = coef_wr_addr_r;
  assign o_coef_wr_data = coef_data_r;
  assign o_coef_wr_mode = chan_shadow_r.mode;
  assign o_gain_wr_valid = gain_valid_r;
  assign o_gain_wr_addr = gain_wr_addr_r;
  assign o_gain_wr_data = gain_data_r;
  assign o_delay_wr_valid = delay_valid_r;
  assign o_delay_wr_addr = delay_wr_addr_r;
  assign o_delay_wr_data = delay_data_r;
  assign o_ring_window.base = {ring_base_r, RING_BASE_LSB'(0)};
  assign o_ring_window.size = ring_size_r;
  assign o_ring_seg_log2 = ring_seg_log2_r;
  assign o_ring_nseg = ring_nseg_r;
  assign o_ring_enable = ring_enable_r;
  assign o_irq_global = |(irq_status_r & irq_enable_r);
  assign o_epoch_change = epoch_change;
  assign o_chan_take = chan_take;
  assign o_ring_take = ring_take;
  assign o_chan_mode = chan_cfg_r.mode;
  assign o_chan_new_mode = chan_pend_cfg_r.mode;

`ifndef SYNTHESIS
  // Table writes never reach a bank that a pending commit may swap
  a_table_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_wr_valid && (i_wr_word inside {REG_COEF_DATA, REG_GAIN_DATA, REG_DELAY_DATA}) |-> !table_hold);

  // Gain and delay writes never reach a bank the first new-mode frame will use
  a_table_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_wr_valid && (i_wr_word inside {REG_GAIN_DATA, REG_DELAY_DATA}) |-> !active_wait_r);

  // Delay writes never reach a bank that an old stream still reads
  a_delay_engine_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_wr_valid && (i_wr_word == REG_DELAY_DATA) |-> !i_delay_hold);

  // Channel commit pulses once per accepted check, never while pending
  a_chan_commit :
  assert property (@(posedge clk) disable iff (!rst_n) o_chan_commit |-> !$past(
      chan_pend_r
  ) && chan_pend_r);

  // Ring configuration stays fixed while the ring is enabled
  a_ring_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ring_enable_r && $past(
      ring_enable_r
  ) |-> $stable(
      o_ring_window.base
  ) && $stable(
      ring_nseg_r
  ) && $stable(
      ring_seg_log2_r
  ));

  // Ring enable comes only from an accepted check
  a_ring_enable :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ring_enable_r
  ) |-> $past(
      i_ring_done && i_admit_accept
  ));
`endif

endmodule
