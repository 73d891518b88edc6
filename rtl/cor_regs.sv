// Control and status registers

module cor_regs
  import cor_pkg::*;
  import cor_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input logic [2:0] i_s_axil_awprot,
    input logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input logic [AXIL_STRB_W-1:0] i_s_axil_wstrb,
    output logic o_s_axil_bvalid,
    input logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input logic [2:0] i_s_axil_arprot,
    output logic o_s_axil_rvalid,
    input logic i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,

    // Channelizer mode
    output cor_chan_cfg_t o_chan_shadow,
    output logic o_chan_commit,
    input logic i_chan_commit_done,
    input logic i_chan_pending,
    input cor_chan_active_t i_chan_active,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic i_invalid_active,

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

    // Instances
    output cor_inst_cfg_t o_inst_cfg[NUM_INST],
    output cor_inst_state_e o_inst_state[NUM_INST],
    output logic [NUM_INST-1:0] o_inst_restart,
    input logic [NUM_INST-1:0] i_inst_fault,
    input cor_fault_e i_inst_fault_cause[NUM_INST],
    input logic [SEG_CNT_W-1:0] i_inst_pinned[NUM_INST],
    output logic [LOAD_W-1:0] o_inst_load[NUM_INST],

    // Search path
    input logic [QUEUE_LEVEL_W-1:0] i_cand_level[NUM_INST],
    input cor_cand_t i_cand_head[NUM_INST],
    output logic [NUM_INST-1:0] o_cand_pop,
    input logic [NUM_INST-1:0] i_cand_event,
    input logic [NUM_INST-1:0] i_excise_event,
    input logic [NUM_INST-1:0] i_quota_drop_event,
    input logic [NUM_INST-1:0] i_queue_drop_event,
    input logic [NUM_INST-1:0] i_trig_refused_event,
    input logic [NUM_INST-1:0] i_block_done,
    input logic [FRAME_W-1:0] i_start_frame[NUM_INST],

    // Triggers, pins and dumps
    input cor_trig_refuse_e i_trig_refuse_reason[NUM_INST],
    input logic [NUM_INST-1:0] i_span_busy,
    input logic [SEG_CNT_W-1:0] i_token_level[NUM_INST],
    input logic [NUM_INST-1:0] i_dump_event,
    input logic [NUM_INST-1:0] i_dump_done_event,
    input logic [NUM_INST-1:0] i_sk_flag_event,

    // Interrupts
    output logic [NUM_INST-1:0] o_irq_inst,
    output logic o_irq_global
);

  localparam int GROUP_W = 8;
  localparam int COUNT_W = 32;
  localparam int RING_BASE_LSB = 16;
  localparam int RING_BASE_W = AXI_ADDR_W - RING_BASE_LSB;
  localparam logic [GROUP_W-1:0] INST_GROUP = INST_BASE[AXIL_ADDR_W-1:GROUP_W];
  localparam int SETTLE_W = 2;
  // A pop leaves as a registered pulse, the sifter applies it a clock later
  // and the head is registered again here, so reads wait two clocks.
  localparam logic [SETTLE_W-1:0] POP_SETTLE = SETTLE_W'(2);

  // Register access
  logic wr_valid;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic wr_hold;
  logic [AXIL_ADDR_W-1:0] rd_addr;
  logic [AXIL_DATA_W-1:0] rd_data;
  logic rd_hold;
  logic [AXIL_ADDR_W-1:0] wr_word;
  logic [AXIL_ADDR_W-1:0] rd_word;
  logic wr_global;
  logic rd_global;
  logic [NUM_INST-1:0] wr_inst;
  logic [NUM_INST-1:0] rd_inst;
  logic gw_valid;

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

  // Instance groups and admission
  logic [AXIL_DATA_W-1:0] inst_rd_data[NUM_INST];
  logic [NUM_INST-1:0] inst_push;
  logic push_valid;
  logic [2:0] push_id;
  cor_inst_cfg_t inst_shadow[NUM_INST];
  logic [AXIL_DATA_W-1:0] inst_load[NUM_INST];
  logic [NUM_INST-1:0] inst_done;
  logic chan_done;
  logic ring_done;
  logic admit_accept;
  cor_commit_e admit_result;
  logic [AXIL_DATA_W-1:0] admit_load;

  // Mode change and candidate pops
  logic [EPOCH_W-1:0] epoch_r;
  logic epoch_change;
  logic pop_write;
  logic [SETTLE_W-1:0] pop_settle_r;

  // Ignore protection, strobes and byte offsets because every access is a full word
  logic unused_ok;
  assign unused_ok = ^{
    i_s_axil_awprot,
    i_s_axil_arprot,
    i_s_axil_wstrb,
    wr_addr[1:0],
    rd_addr[1:0],
    i_chan_active.fft_scale[FFT_SCALE_W-1:CHAN_SCALE_R3_W],
    i_chan_active.pfb_shift,
    i_chan_active.req_shift
  };

  cor_regs_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr(i_s_axil_awaddr),
      .i_s_axil_wvalid(i_s_axil_wvalid),
      .o_s_axil_wready(o_s_axil_wready),
      .i_s_axil_wdata(i_s_axil_wdata),
      .o_s_axil_bvalid(o_s_axil_bvalid),
      .i_s_axil_bready(i_s_axil_bready),
      .o_s_axil_bresp(o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr(i_s_axil_araddr),
      .o_s_axil_rvalid(o_s_axil_rvalid),
      .i_s_axil_rready(i_s_axil_rready),
      .o_s_axil_rdata(o_s_axil_rdata),
      .o_s_axil_rresp(o_s_axil_rresp),
      .o_wr_valid(wr_valid),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .i_wr_hold(wr_hold),
      .o_rd_addr(rd_addr),
      .i_rd_data(rd_data),
      .i_rd_hold(rd_hold)
  );

  // Decode word addresses
  assign wr_word   = {wr_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign rd_word   = {rd_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign wr_global = (wr_word < INST_BASE);
  assign rd_global = (rd_word < INST_BASE);
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      wr_inst[k] = (wr_word[AXIL_ADDR_W-1:GROUP_W] == INST_GROUP + GROUP_W'(k));
      rd_inst[k] = (rd_word[AXIL_ADDR_W-1:GROUP_W] == INST_GROUP + GROUP_W'(k));
    end
  end
  assign gw_valid   = wr_valid && wr_global;

  // Hold writes that would disturb a commit in progress
  assign chan_busy  = chan_pend_r || i_chan_pending;
  assign table_hold = chan_req_r || chan_busy;
  always_comb begin
    wr_hold = 1'b0;
    if (wr_global) begin
      unique case (wr_word)
        REG_COEF_DATA: wr_hold = table_hold;
        REG_GAIN_DATA, REG_DELAY_DATA: wr_hold = table_hold || active_wait_r;
        REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SEG, REG_RING_CTRL: wr_hold = ring_req_r;
        default: ;
      endcase
    end else if (wr_word[GROUP_W-1:0] == INST_CAND_POP) begin
      wr_hold = (pop_settle_r != '0);
    end
  end

  // Hold reads and the next pop until a pop has reached the head registers.
  // CAND_LEVEL and CAND_HEAD0..3 show the new head from the second clock
  // after the pop's write response is raised, and a read that arrives
  // earlier waits for it, so no read after the response sees the old head.
  assign pop_write = wr_valid && (|wr_inst) && (wr_word[GROUP_W-1:0] == INST_CAND_POP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_settle_r <= '0;
    end else if (pop_write) begin
      pop_settle_r <= POP_SETTLE;
    end else if (pop_settle_r != '0) begin
      pop_settle_r <= pop_settle_r - 1'b1;
    end
  end

  assign rd_hold = (pop_settle_r != '0);

  // Restart running instances in the clock after the epoch moves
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
    end else if (gw_valid) begin
      unique case (wr_word)
        REG_SCRATCH: scratch_r <= wr_data;
        REG_CHAN_MODE: begin
          chan_shadow_r.mode <= cor_mode_e'(wr_data[CHAN_MODE_SIZE_LSB+:CHAN_MODE_SIZE_W]);
          chan_shadow_r.swap_coef <= wr_data[CHAN_MODE_SWAP_COEF_LSB];
          chan_shadow_r.swap_gain <= wr_data[CHAN_MODE_SWAP_GAIN_LSB];
          chan_shadow_r.swap_delay <= wr_data[CHAN_MODE_SWAP_DELAY_LSB];
        end
        REG_CHAN_SCALE: begin
          chan_shadow_r.fft_scale <= wr_data[CHAN_SCALE_R3_LSB+:FFT_SCALE_W];
        end
        REG_CHAN_SHIFT: begin
          chan_shadow_r.pfb_shift <= wr_data[CHAN_SHIFT_PFB_LSB+:CHAN_SHIFT_PFB_W];
          chan_shadow_r.req_shift <= wr_data[CHAN_SHIFT_REQ_LSB+:CHAN_SHIFT_REQ_W];
        end
        default: ;
      endcase
    end
  end

  // Queue, decide and pulse the mode commit
  assign chan_busy_refuse = gw_valid && (wr_word == REG_CHAN_COMMIT) &&
      wr_data[CHAN_COMMIT_GO_LSB] && (chan_req_r || chan_busy);
  assign chan_take = gw_valid && (wr_word == REG_CHAN_COMMIT) && wr_data[CHAN_COMMIT_GO_LSB] &&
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
      chan_commit_r <= chan_done && admit_accept;
      if (chan_done) begin
        chan_req_r <= 1'b0;
      end else if (chan_take) begin
        chan_req_r <= 1'b1;
      end

      if (chan_take) begin
        chan_pend_cfg_r <= chan_shadow_r;
      end

      if (chan_done && admit_accept) begin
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
      end else if (chan_done && !chan_later_r) begin
        chan_refused_r <= !admit_accept;
        chan_reason_r  <= admit_result;
      end

      if (chan_done) begin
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
      coef_valid_r  <= gw_valid && (wr_word == REG_COEF_DATA);
      gain_valid_r  <= gw_valid && (wr_word == REG_GAIN_DATA);
      delay_valid_r <= gw_valid && (wr_word == REG_DELAY_DATA);
      if (gw_valid) begin
        unique case (wr_word)
          REG_COEF_ADDR: coef_addr_r <= wr_data[COEF_INDEX_LSB+:COEF_INDEX_W];
          REG_COEF_DATA: coef_addr_r <= coef_addr_r + 1'b1;
          REG_GAIN_ADDR: gain_addr_r <= wr_data[GAIN_INDEX_LSB+:GAIN_INDEX_W];
          REG_GAIN_DATA: gain_addr_r <= gain_addr_r + 1'b1;
          REG_DELAY_ADDR: delay_addr_r <= wr_data[DELAY_INDEX_LSB+:DELAY_INDEX_W];
          REG_DELAY_DATA: delay_addr_r <= delay_addr_r + 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    coef_wr_addr_r <= coef_addr_r;
    coef_data_r <= wr_data[COEF_VALUE_LSB+:COEF_VALUE_W];
    gain_wr_addr_r <= gain_addr_r;
    gain_data_r <= wr_data[GAIN_VALUE_LSB+:GAIN_VALUE_W];
    delay_wr_addr_r <= delay_addr_r;
    delay_data_r <= wr_data[DELAY_VALUE_LSB+:DELAY_VALUE_W];
  end

  // Write ring configuration only while stopped
  assign ring_writable = !ring_enable_r && !i_ring_running;
  assign ring_take = gw_valid && (wr_word == REG_RING_CTRL) && wr_data[RING_CTRL_ENABLE_LSB] &&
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
      if (gw_valid && ring_writable) begin
        unique case (wr_word)
          REG_RING_BASE_LO:
          ring_base_r[RING_BASE_LO_ADDR_W-1:0] <=
              wr_data[RING_BASE_LO_ADDR_LSB+:RING_BASE_LO_ADDR_W];
          REG_RING_BASE_HI:
          ring_base_r[RING_BASE_W-1:RING_BASE_LO_ADDR_W] <=
              wr_data[RING_BASE_HI_ADDR_LSB+:RING_BASE_HI_ADDR_W];
          REG_RING_SEG: begin
            ring_seg_log2_r <= wr_data[RING_SEG_LOG2_LSB+:RING_SEG_LOG2_W];
            ring_nseg_r <= wr_data[RING_SEG_NSEG_LSB+:RING_SEG_NSEG_W];
          end
          default: ;
        endcase
      end

      if (ring_done) begin
        ring_req_r <= 1'b0;
        ring_enable_r <= admit_accept;
        ring_refused_r <= !admit_accept;
      end else if (gw_valid && (wr_word == REG_RING_CTRL)) begin
        if (!wr_data[RING_CTRL_ENABLE_LSB]) begin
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
    irq_set[IRQ_CHAN_REFUSED] = (chan_done && !admit_accept) || chan_busy_refuse;
    irq_set[IRQ_RING_DROP] = i_ring_drop_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_sat_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      if (gw_valid && (wr_word == REG_FFT_SAT_FLAGS)) begin
        fft_sat_r <= (fft_sat_r & ~wr_data[NUM_SAT_STAGES-1:0]) | i_fft_sat_stage;
      end else begin
        fft_sat_r <= fft_sat_r | i_fft_sat_stage;
      end
      if (gw_valid && (wr_word == REG_IRQ_STATUS)) begin
        irq_status_r <= (irq_status_r & ~wr_data[GLOBAL_IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      if (gw_valid && (wr_word == REG_IRQ_ENABLE)) begin
        irq_enable_r <= wr_data[GLOBAL_IRQ_W-1:0];
      end
    end
  end

  // Instance groups
  for (genvar k = 0; k < NUM_INST; k++) begin : g_inst
    cor_regs_inst u_inst (
        .clk(clk),
        .rst_n(rst_n),
        .i_wr_valid(wr_valid && wr_inst[k]),
        .i_wr_offset(wr_word[GROUP_W-1:0]),
        .i_wr_data(wr_data),
        .i_rd_offset(rd_word[GROUP_W-1:0]),
        .o_rd_data(inst_rd_data[k]),
        .o_commit_push(inst_push[k]),
        .o_shadow(inst_shadow[k]),
        .i_commit_done(inst_done[k]),
        .i_commit_accept(admit_accept),
        .i_commit_result(admit_result),
        .i_commit_load(admit_load),
        .o_load(inst_load[k]),
        .o_cfg(o_inst_cfg[k]),
        .o_state(o_inst_state[k]),
        .o_restart(o_inst_restart[k]),
        .i_fault(i_inst_fault[k]),
        .i_fault_cause(i_inst_fault_cause[k]),
        .i_epoch_change(epoch_change),
        .i_start_frame(i_start_frame[k]),
        .i_cand_level(i_cand_level[k]),
        .i_cand_head(i_cand_head[k]),
        .o_cand_pop(o_cand_pop[k]),
        .i_cand_event(i_cand_event[k]),
        .i_excise_event(i_excise_event[k]),
        .i_quota_drop_event(i_quota_drop_event[k]),
        .i_queue_drop_event(i_queue_drop_event[k]),
        .i_trig_refused_event(i_trig_refused_event[k]),
        .i_block_done(i_block_done[k]),
        .i_trig_refuse_reason(i_trig_refuse_reason[k]),
        .i_span_busy(i_span_busy[k]),
        .i_pinned(i_inst_pinned[k]),
        .i_token_level(i_token_level[k]),
        .i_dump_event(i_dump_event[k]),
        .i_dump_done_event(i_dump_done_event[k]),
        .i_sk_flag_event(i_sk_flag_event[k]),
        .o_irq(o_irq_inst[k])
    );
  end

  // Encode the one request a write can make
  always_comb begin
    push_valid = chan_take || ring_take || (|inst_push);
    push_id = '0;
    if (chan_take) begin
      push_id = 3'(NUM_INST);
    end else if (ring_take) begin
      push_id = 3'(NUM_INST + 1);
    end
    for (int k = 0; k < NUM_INST; k++) begin
      if (inst_push[k]) begin
        push_id = 3'(k);
      end
    end
  end

  cor_regs_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .i_push_valid(push_valid),
      .i_push_id(push_id),
      .i_inst_shadow(inst_shadow),
      .i_inst_cfg(o_inst_cfg),
      .i_inst_state(o_inst_state),
      .i_inst_load(inst_load),
      .i_inst_pinned(i_inst_pinned),
      .i_chan_mode(chan_cfg_r.mode),
      .i_chan_new_mode(chan_pend_cfg_r.mode),
      .i_ring_window(o_ring_window),
      .i_ring_enabled(ring_enable_r),
      .i_ring_seg_log2(ring_seg_log2_r),
      .i_ring_nseg(ring_nseg_r),
      .o_inst_done(inst_done),
      .o_chan_done(chan_done),
      .o_ring_done(ring_done),
      .o_accept(admit_accept),
      .o_result(admit_result),
      .o_load(admit_load)
  );

  // Select read data
  always_comb begin
    rd_data = '0;
    for (int k = 0; k < NUM_INST; k++) begin
      if (rd_inst[k]) begin
        rd_data = inst_rd_data[k];
      end
    end
    if (rd_global) begin
      unique case (rd_word)
        REG_ID: rd_data = ID_VALUE;
        REG_VERSION: rd_data = VERSION_VALUE;
        REG_CAPS: begin
          rd_data[CAPS_CHAN_LOG2_LSB+:CAPS_CHAN_LOG2_W] = CAPS_CHAN_LOG2_W'($clog2(MAX_CHANNELS));
          rd_data[CAPS_INST_LSB+:CAPS_INST_W] = CAPS_INST_W'(NUM_INST);
          rd_data[CAPS_LANES_LSB+:CAPS_LANES_W] = CAPS_LANES_W'(NUM_LANES);
          rd_data[CAPS_SEGMENTS_LSB+:CAPS_SEGMENTS_W] = CAPS_SEGMENTS_W'(MAX_SEGMENTS);
        end
        REG_SCRATCH: rd_data = scratch_r;
        REG_CHAN_MODE: begin
          rd_data[CHAN_MODE_SIZE_LSB+:CHAN_MODE_SIZE_W] = chan_shadow_r.mode;
          rd_data[CHAN_MODE_SWAP_COEF_LSB] = chan_shadow_r.swap_coef;
          rd_data[CHAN_MODE_SWAP_GAIN_LSB] = chan_shadow_r.swap_gain;
          rd_data[CHAN_MODE_SWAP_DELAY_LSB] = chan_shadow_r.swap_delay;
        end
        REG_CHAN_SCALE: rd_data[CHAN_SCALE_R3_LSB+:FFT_SCALE_W] = chan_shadow_r.fft_scale;
        REG_CHAN_SHIFT: begin
          rd_data[CHAN_SHIFT_PFB_LSB+:CHAN_SHIFT_PFB_W] = chan_shadow_r.pfb_shift;
          rd_data[CHAN_SHIFT_REQ_LSB+:CHAN_SHIFT_REQ_W] = chan_shadow_r.req_shift;
        end
        REG_CHAN_STATUS: begin
          rd_data[CHAN_STATUS_PENDING] = table_hold;
          rd_data[CHAN_STATUS_REFUSED] = chan_refused_r;
          rd_data[CHAN_STATUS_INVALID] = i_invalid_active;
          rd_data[CHAN_STATUS_REASON_LSB+:CHAN_STATUS_REASON_W] = chan_reason_r;
          rd_data[CHAN_STATUS_EPOCH_LSB+:CHAN_STATUS_EPOCH_W] = i_epoch;
        end
        REG_CHAN_ACTIVE: begin
          rd_data[CHAN_ACTIVE_SIZE_LSB+:CHAN_ACTIVE_SIZE_W] = i_chan_active.mode;
          rd_data[CHAN_ACTIVE_COEF_BANK_LSB] = i_chan_active.coef_bank;
          rd_data[CHAN_ACTIVE_GAIN_BANK_LSB] = i_chan_active.gain_bank;
          rd_data[CHAN_ACTIVE_DELAY_BANK_LSB] = i_chan_active.delay_bank;
          rd_data[CHAN_ACTIVE_R3_LSB+:CHAN_ACTIVE_R3_W] =
              i_chan_active.fft_scale[CHAN_SCALE_R3_LSB+:CHAN_SCALE_R3_W];
        end
        REG_COEF_ADDR: rd_data[COEF_INDEX_LSB+:COEF_INDEX_W] = coef_addr_r;
        REG_GAIN_ADDR: rd_data[GAIN_INDEX_LSB+:GAIN_INDEX_W] = gain_addr_r;
        REG_DELAY_ADDR: rd_data[DELAY_INDEX_LSB+:DELAY_INDEX_W] = delay_addr_r;
        REG_RING_BASE_LO:
        rd_data[RING_BASE_LO_ADDR_LSB+:RING_BASE_LO_ADDR_W] = ring_base_r[RING_BASE_LO_ADDR_W-1:0];
        REG_RING_BASE_HI:
        rd_data[RING_BASE_HI_ADDR_LSB+:RING_BASE_HI_ADDR_W] =
            ring_base_r[RING_BASE_W-1:RING_BASE_LO_ADDR_W];
        REG_RING_SEG: begin
          rd_data[RING_SEG_LOG2_LSB+:RING_SEG_LOG2_W] = ring_seg_log2_r;
          rd_data[RING_SEG_NSEG_LSB+:RING_SEG_NSEG_W] = ring_nseg_r;
        end
        REG_RING_CTRL: rd_data[RING_CTRL_ENABLE_LSB] = ring_enable_r;
        REG_RING_STATUS: begin
          rd_data[RING_STATUS_RUNNING_LSB] = i_ring_running;
          rd_data[RING_STATUS_REFUSED_LSB] = ring_refused_r;
          rd_data[RING_STATUS_FAULT_LSB] = i_ring_fault;
          rd_data[RING_STATUS_SEGMENT_LSB+:RING_STATUS_SEGMENT_W] = i_ring_segment;
        end
        REG_RING_SLOT: rd_data = i_ring_slot;
        REG_GAP_COUNT: rd_data = gap_count;
        REG_ONEPOL_COUNT: rd_data = onepol_count;
        REG_GAP_EXP_LO: rd_data = gap_exp_r[31:0];
        REG_GAP_EXP_HI: rd_data = gap_exp_r[63:32];
        REG_GAP_SEEN_LO: rd_data = gap_seen_r[31:0];
        REG_GAP_SEEN_HI: rd_data = gap_seen_r[63:32];
        REG_PFB_SAT_COUNT: rd_data = pfb_sat_count;
        REG_FFT_SAT_FLAGS: rd_data[NUM_SAT_STAGES-1:0] = fft_sat_r;
        REG_REQ_SAT_COUNT: rd_data = req_sat_count;
        REG_FRAME_DROP_COUNT: rd_data = frame_drop_count;
        REG_FRAME_COUNT: rd_data = frame_count;
        REG_RING_DROP_COUNT: rd_data = ring_drop_count;
        REG_IRQ_STATUS: rd_data[GLOBAL_IRQ_W-1:0] = irq_status_r;
        REG_IRQ_ENABLE: rd_data[GLOBAL_IRQ_W-1:0] = irq_enable_r;
        default: ;
      endcase
    end
  end

  // Pass admitted loads to the scheduler, every accepted load is below 2^LOAD_W
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      o_inst_load[k] = inst_load[k][LOAD_W-1:0];
    end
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

`ifndef SYNTHESIS
  // Table writes never reach a bank that a pending commit may swap
  a_table_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      gw_valid && (wr_word inside {REG_COEF_DATA, REG_GAIN_DATA, REG_DELAY_DATA}) |-> !table_hold);

  // Gain and delay writes never reach a bank the first new-mode frame will use
  a_table_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      gw_valid && (wr_word inside {REG_GAIN_DATA, REG_DELAY_DATA}) |-> !active_wait_r);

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

  // At most one commit request per write
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({chan_take, ring_take, inst_push}));

  // No read is taken while a pop settles, and pops never overlap
  a_pop_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pop_write |=> rd_hold [* 2]);
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop_write |=> !pop_write [* 2]);
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_cand_pop));

  // Ring enable comes only from an accepted check
  a_ring_enable :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ring_enable_r
  ) |-> $past(
      ring_done && admit_accept
  ));
`endif

endmodule
