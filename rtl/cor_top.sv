// Coriander-FRB top level

module cor_top
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC, X polarization
    input logic i_adc_x_valid,
    input logic [ADC_DATA_W-1:0] i_adc_x_data,
    input logic [ADC_COUNT_W-1:0] i_adc_x_count,

    // ADC, Y polarization
    input logic i_adc_y_valid,
    input logic [ADC_DATA_W-1:0] i_adc_y_data,
    input logic [ADC_COUNT_W-1:0] i_adc_y_count,

    // Channel output stream
    output logic o_chan_tvalid,
    input logic i_chan_tready,
    output logic [CHAN_TDATA_W-1:0] o_chan_tdata,
    output logic o_chan_tlast,
    output logic [CHAN_TUSER_W-1:0] o_chan_tuser,

    // Dump stream
    output logic o_dump_tvalid,
    input logic i_dump_tready,
    output logic [DUMP_TDATA_W-1:0] o_dump_tdata,
    output logic [DUMP_TKEEP_W-1:0] o_dump_tkeep,
    output logic o_dump_tlast,
    output logic [DUMP_TUSER_W-1:0] o_dump_tuser,
    output logic [DUMP_TID_W-1:0] o_dump_tid,

    // Memory, AXI4 master write address
    output logic o_m_axi_awvalid,
    input logic i_m_axi_awready,
    output logic [AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [2:0] o_m_axi_awsize,
    output logic [1:0] o_m_axi_awburst,

    // Memory, write data
    output logic o_m_axi_wvalid,
    input logic i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic o_m_axi_wlast,

    // Memory, write response
    input logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input logic [AXI_ID_W-1:0] i_m_axi_bid,
    input logic [1:0] i_m_axi_bresp,

    // Memory, read address
    output logic o_m_axi_arvalid,
    input logic i_m_axi_arready,
    output logic [AXI_ID_W-1:0] o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [2:0] o_m_axi_arsize,
    output logic [1:0] o_m_axi_arburst,

    // Memory, read data
    input logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input logic [AXI_ID_W-1:0] i_m_axi_rid,
    input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input logic [1:0] i_m_axi_rresp,
    input logic i_m_axi_rlast,

    // Control, AXI4-Lite slave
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

    // Interrupts
    output logic [NUM_INST-1:0] o_irq_inst,
    output logic o_irq_global
);

  localparam cor_mode_e RESET_MODE = MODE_256;

  // Channelizer control
  cor_chan_cfg_t chan_shadow;
  cor_chan_active_t chan_active;
  logic chan_commit;
  logic chan_commit_done;
  logic chan_pending;
  logic [EPOCH_W-1:0] chan_epoch;
  logic invalid_active;

  // Table load ports
  logic coef_wr_valid;
  logic [COEF_ADDR_W-1:0] coef_wr_addr;
  logic [COEF_W-1:0] coef_wr_data;
  cor_mode_e coef_wr_mode;
  logic gain_wr_valid;
  logic [CHAN_W-1:0] gain_wr_addr;
  logic [GAIN_W-1:0] gain_wr_data;
  logic delay_wr_valid;
  logic [CHAN_W-1:0] delay_wr_addr;
  logic [UFRAC_W-1:0] delay_wr_data;
  logic delay_hold;

  // Ingest to filter
  logic switch_req;
  cor_mode_e switch_mode;
  logic switch_ack;
  logic word_valid;
  cor_hop_word_t word;
  logic word_row_gap;

  // Filter to FFT to requantizer
  logic lane_valid;
  cor_lane_beat_t lane;
  logic fft_valid;
  cor_lane_beat_t fft_beat;
  logic fft_idle;
  logic [NUM_SAT_STAGES-1:0] fft_sat_stage;
  logic req_valid;
  cor_req_beat_t req_beat;

  // Events
  logic gap_event;
  logic [ADC_COUNT_W-1:0] gap_exp;
  logic [ADC_COUNT_W-1:0] gap_seen;
  logic onepol_event;
  logic [SAT_EVENT_W-1:0] pfb_sat_count;
  logic frame_event;
  logic [SAT_EVENT_W-1:0] req_sat_count;
  logic frame_drop_event;
  logic ring_drop_event;
  logic ring_fault;
  logic ring_writer_fault;

  // Ring configuration
  cor_window_t ring_window;
  logic [SEG_LOG2_W-1:0] ring_seg_log2;
  logic [SEG_CNT_W-1:0] ring_nseg;
  logic ring_enable;
  logic ring_running;
  logic [SEG_W-1:0] ring_segment;
  logic [SLOT_SEQ_W-1:0] ring_slot;

  // Instances
  cor_inst_cfg_t inst_cfg[NUM_INST];
  cor_inst_state_e inst_state[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  logic [NUM_INST-1:0] search_restart;
  logic [NUM_INST-1:0] inst_fault;
  cor_fault_e inst_fault_cause[NUM_INST];
  logic [NUM_INST-1:0] plan_fault;
  cor_plan_rule_e plan_rule[NUM_INST];
  logic [ENTRY_IDX_W-1:0] plan_entry[NUM_INST];
  logic [SAT_INC_W-1:0] tree_sat_count[NUM_INST];
  logic engine_plan_fault_valid;
  cor_tree_plan_fault_t engine_plan_fault;
  logic engine_sat_valid;
  logic [INST_W-1:0] engine_sat_inst;
  logic [SAT_COUNT_W-1:0] engine_sat_count;
  logic [SEG_CNT_W-1:0] inst_pinned[NUM_INST];
  logic [LOAD_W-1:0] inst_load[NUM_INST];

  // Search path
  logic [NUM_INST-1:0] pow_valid;
  cor_pow_beat_t pow[NUM_INST];
  logic [NUM_INST-1:0] excise_event;
  logic [FRAME_W-1:0] start_frame[NUM_INST];
  logic [TIME_W-1:0] ring_samples[NUM_INST];
  logic [TIME_W-1:0] oldest_sample[NUM_INST];
  logic [NUM_INST-1:0] overrun;
  logic [NUM_INST-1:0] fetch_busy;
  logic sk_req_valid;
  cor_sk_req_t sk_req;
  logic [SK_WORD_CHANNELS-1:0] sk_inst_flags[NUM_INST];
  logic [SK_WORD_CHANNELS-1:0] sk_flags;
  logic [NUM_INST-1:0] block_done;
  logic [NUM_INST-1:0] block_start;
  cor_inst_cfg_t block_cfg[NUM_INST];
  cor_inst_cfg_t search_cfg[NUM_INST];
  logic drain_valid;
  logic drain_ready;
  cor_drain_beat_t drain;
  logic event_valid;
  cor_peak_t peak_event;
  logic [QUEUE_LEVEL_W-1:0] cand_level[NUM_INST];
  cor_cand_t cand_head[NUM_INST];
  logic [NUM_INST-1:0] cand_pop;
  logic [NUM_INST-1:0] cand_event;
  logic [NUM_INST-1:0] quota_drop_event;
  logic [NUM_INST-1:0] queue_drop_event;
  logic [NUM_INST-1:0] trig_drop_event;
  logic trig_valid;
  logic trig_ready;
  cor_trig_t trig;
  logic [NUM_INST-1:0] trig_refused_event;

  // Trigger status, tokens, dumps and spectral kurtosis flags
  cor_trig_refuse_e trig_refuse_reason[NUM_INST];
  logic [NUM_INST-1:0] span_busy;
  logic [SEG_CNT_W-1:0] token_level[NUM_INST];
  logic [NUM_INST-1:0] dump_event;
  logic [NUM_INST-1:0] dump_done_event;
  logic [NUM_INST-1:0] sk_flag_event;

  // Memory clients
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  cor_mem_req_t wr_req[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_data_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_resp_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_resp_err;
  logic [NUM_WR_CLIENTS-1:0] wr_req_fault;
  // Only the tree write client follows each decision on its writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_WR_CLIENTS-1:0] wr_req_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  cor_mem_req_t rd_req[NUM_RD_CLIENTS];
  logic [NUM_RD_CLIENTS-1:0] rd_data_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic [NUM_RD_CLIENTS-1:0] rd_last;
  logic [NUM_RD_CLIENTS-1:0] rd_err;
  logic [NUM_RD_CLIENTS-1:0] rd_req_fault;
  // Only the window fetch and the tree read client follow each decision on their reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_RD_CLIENTS-1:0] rd_req_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  cor_window_t window[NUM_OWNERS];
  logic [NUM_OWNERS-1:0] window_en;
  logic [NUM_OWNERS-1:0] owner_fault;
  // The ring's fault cause is not reported
  /* verilator lint_off UNUSEDSIGNAL */
  cor_fault_e owner_fault_cause[NUM_OWNERS];
  /* verilator lint_on UNUSEDSIGNAL */
  // Control registers
  cor_regs #(
      .TREE_ENABLE(1'b1)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .i_s_axil_awvalid    (i_s_axil_awvalid),
      .o_s_axil_awready    (o_s_axil_awready),
      .i_s_axil_awaddr     (i_s_axil_awaddr),
      .i_s_axil_awprot     (i_s_axil_awprot),
      .i_s_axil_wvalid     (i_s_axil_wvalid),
      .o_s_axil_wready     (o_s_axil_wready),
      .i_s_axil_wdata      (i_s_axil_wdata),
      .i_s_axil_wstrb      (i_s_axil_wstrb),
      .o_s_axil_bvalid     (o_s_axil_bvalid),
      .i_s_axil_bready     (i_s_axil_bready),
      .o_s_axil_bresp      (o_s_axil_bresp),
      .i_s_axil_arvalid    (i_s_axil_arvalid),
      .o_s_axil_arready    (o_s_axil_arready),
      .i_s_axil_araddr     (i_s_axil_araddr),
      .i_s_axil_arprot     (i_s_axil_arprot),
      .o_s_axil_rvalid     (o_s_axil_rvalid),
      .i_s_axil_rready     (i_s_axil_rready),
      .o_s_axil_rdata      (o_s_axil_rdata),
      .o_s_axil_rresp      (o_s_axil_rresp),
      .o_chan_shadow       (chan_shadow),
      .o_chan_commit       (chan_commit),
      .i_chan_commit_done  (chan_commit_done),
      .i_chan_pending      (chan_pending),
      .i_chan_active       (chan_active),
      .i_epoch             (chan_epoch),
      .i_invalid_active    (invalid_active),
      .o_coef_wr_valid     (coef_wr_valid),
      .o_coef_wr_addr      (coef_wr_addr),
      .o_coef_wr_data      (coef_wr_data),
      .o_coef_wr_mode      (coef_wr_mode),
      .o_gain_wr_valid     (gain_wr_valid),
      .o_gain_wr_addr      (gain_wr_addr),
      .o_gain_wr_data      (gain_wr_data),
      .o_delay_wr_valid    (delay_wr_valid),
      .o_delay_wr_addr     (delay_wr_addr),
      .o_delay_wr_data     (delay_wr_data),
      .i_delay_hold        (delay_hold),
      .i_gap_event         (gap_event),
      .i_gap_exp           (gap_exp),
      .i_gap_seen          (gap_seen),
      .i_onepol_event      (onepol_event),
      .i_pfb_sat_count     (pfb_sat_count),
      .i_frame_event       (frame_event),
      .i_fft_sat_stage     (fft_sat_stage),
      .i_req_sat_count     (req_sat_count),
      .i_frame_drop_event  (frame_drop_event),
      .i_ring_drop_event   (ring_drop_event),
      .i_ring_fault        (ring_fault),
      .o_ring_window       (ring_window),
      .o_ring_seg_log2     (ring_seg_log2),
      .o_ring_nseg         (ring_nseg),
      .o_ring_enable       (ring_enable),
      .i_ring_running      (ring_running),
      .i_ring_segment      (ring_segment),
      .i_ring_slot         (ring_slot),
      .o_inst_cfg          (inst_cfg),
      .o_inst_state        (inst_state),
      .o_inst_restart      (inst_restart),
      .i_inst_fault        (inst_fault),
      .i_inst_fault_cause  (inst_fault_cause),
      .i_inst_plan_fault   (plan_fault),
      .i_inst_plan_rule    (plan_rule),
      .i_inst_plan_entry   (plan_entry),
      .i_inst_pinned       (inst_pinned),
      .o_inst_load         (inst_load),
      .i_cand_level        (cand_level),
      .i_cand_head         (cand_head),
      .o_cand_pop          (cand_pop),
      .i_cand_event        (cand_event),
      .i_excise_event      (excise_event),
      .i_quota_drop_event  (quota_drop_event),
      .i_queue_drop_event  (queue_drop_event),
      .i_trig_refused_event(trig_refused_event),
      .i_block_done        (block_done),
      .i_start_frame       (start_frame),
      .i_ring_samples      (ring_samples),
      .i_trig_refuse_reason(trig_refuse_reason),
      .i_span_busy         (span_busy),
      .i_token_level       (token_level),
      .i_dump_event        (dump_event),
      .i_dump_done_event   (dump_done_event),
      .i_sk_flag_event     (sk_flag_event),
      .i_tree_sat_count    (tree_sat_count),
      .o_irq_inst          (o_irq_inst),
      .o_irq_global        (o_irq_global)
  );

  // Sample ingest
  cor_ingest #(
      .RESET_MODE(RESET_MODE)
  ) u_ingest (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_adc_x_valid (i_adc_x_valid),
      .i_adc_x_data  (i_adc_x_data),
      .i_adc_x_count (i_adc_x_count),
      .i_adc_y_valid (i_adc_y_valid),
      .i_adc_y_data  (i_adc_y_data),
      .i_adc_y_count (i_adc_y_count),
      .i_switch_req  (switch_req),
      .i_switch_mode (switch_mode),
      .o_switch_ack  (switch_ack),
      .o_word_valid  (word_valid),
      .o_word        (word),
      .o_word_row_gap(word_row_gap),
      .o_gap_event   (gap_event),
      .o_gap_exp     (gap_exp),
      .o_gap_seen    (gap_seen),
      .o_onepol_event(onepol_event)
  );

  // Polyphase filter and mode sequencing
  cor_pfb #(
      .RESET_MODE(RESET_MODE)
  ) u_pfb (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_word_valid      (word_valid),
      .i_word            (word),
      .i_word_row_gap    (word_row_gap),
      .o_switch_req      (switch_req),
      .o_switch_mode     (switch_mode),
      .i_switch_ack      (switch_ack),
      .i_chan_shadow     (chan_shadow),
      .i_chan_commit     (chan_commit),
      .o_chan_commit_done(chan_commit_done),
      .o_chan_pending    (chan_pending),
      .o_chan_active     (chan_active),
      .o_epoch           (chan_epoch),
      .o_invalid_active  (invalid_active),
      .i_coef_wr_valid   (coef_wr_valid),
      .i_coef_wr_addr    (coef_wr_addr),
      .i_coef_wr_data    (coef_wr_data),
      .i_coef_wr_mode    (coef_wr_mode),
      .i_fft_idle        (fft_idle),
      .o_lane_valid      (lane_valid),
      .o_lane            (lane),
      .o_pfb_sat_count   (pfb_sat_count),
      .o_frame_event     (frame_event)
  );

  // FFT
  cor_fft u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_valid    (lane_valid),
      .i_beat     (lane),
      .i_scale    (chan_active.fft_scale),
      .o_valid    (fft_valid),
      .o_beat     (fft_beat),
      .o_sat_stage(fft_sat_stage),
      .o_idle     (fft_idle)
  );

  // Requantizer and inversion stream
  cor_requant u_requant (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_valid           (fft_valid),
      .i_beat            (fft_beat),
      .i_active          (chan_active),
      .i_gain_wr_valid   (gain_wr_valid),
      .i_gain_wr_addr    (gain_wr_addr),
      .i_gain_wr_data    (gain_wr_data),
      .o_req_valid       (req_valid),
      .o_req             (req_beat),
      .o_chan_tvalid     (o_chan_tvalid),
      .i_chan_tready     (i_chan_tready),
      .o_chan_tdata      (o_chan_tdata),
      .o_chan_tlast      (o_chan_tlast),
      .o_chan_tuser      (o_chan_tuser),
      .o_req_sat_count   (req_sat_count),
      .o_frame_drop_event(frame_drop_event)
  );

  // Voltage ring, triggers and dumps
  cor_ring u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .i_req_valid         (req_valid),
      .i_req               (req_beat),
      .i_ring_window       (ring_window),
      .i_seg_log2          (ring_seg_log2),
      .i_nseg              (ring_nseg),
      .i_enable            (ring_enable),
      .i_mode              (chan_active.mode),
      .i_inst_cfg          (inst_cfg),
      .i_inst_state        (inst_state),
      .i_start_frame       (start_frame),
      .i_trig_valid        (trig_valid),
      .o_trig_ready        (trig_ready),
      .i_trig              (trig),
      .i_trig_drop_event   (trig_drop_event),
      .o_running           (ring_running),
      .o_segment           (ring_segment),
      .o_slot              (ring_slot),
      .o_ring_drop_event   (ring_drop_event),
      .o_fault             (ring_writer_fault),
      .o_trig_refused_event(trig_refused_event),
      .o_trig_refuse_reason(trig_refuse_reason),
      .o_span_busy         (span_busy),
      .o_token_level       (token_level),
      .o_inst_pinned       (inst_pinned),
      .o_dump_event        (dump_event),
      .o_dump_done_event   (dump_done_event),
      .o_wr_req_valid      (wr_req_valid[WR_RING]),
      .i_wr_req_ready      (wr_req_ready[WR_RING]),
      .o_wr_req            (wr_req[WR_RING]),
      .o_wr_data_valid     (wr_data_valid[WR_RING]),
      .i_wr_data_ready     (wr_data_ready[WR_RING]),
      .o_wr_data           (wr_data[WR_RING]),
      .i_wr_resp_valid     (wr_resp_valid[WR_RING]),
      .i_wr_resp_err       (wr_resp_err[WR_RING]),
      .i_wr_req_fault      (wr_req_fault[WR_RING]),
      .o_rd_req_valid      (rd_req_valid[RD_DUMP]),
      .i_rd_req_ready      (rd_req_ready[RD_DUMP]),
      .o_rd_req            (rd_req[RD_DUMP]),
      .i_rd_data_valid     (rd_data_valid[RD_DUMP]),
      .i_rd_data           (rd_data),
      .i_rd_last           (rd_last[RD_DUMP]),
      .i_rd_err            (rd_err[RD_DUMP]),
      .i_rd_req_fault      (rd_req_fault[RD_DUMP]),
      .o_dump_tvalid       (o_dump_tvalid),
      .i_dump_tready       (i_dump_tready),
      .o_dump_tdata        (o_dump_tdata),
      .o_dump_tkeep        (o_dump_tkeep),
      .o_dump_tlast        (o_dump_tlast),
      .o_dump_tuser        (o_dump_tuser),
      .o_dump_tid          (o_dump_tid)
  );

  // Memory manager
  cor_mem u_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_wr_req_valid     (wr_req_valid),
      .o_wr_req_ready     (wr_req_ready),
      .i_wr_req           (wr_req),
      .i_wr_data_valid    (wr_data_valid),
      .o_wr_data_ready    (wr_data_ready),
      .i_wr_data          (wr_data),
      .o_wr_resp_valid    (wr_resp_valid),
      .o_wr_resp_err      (wr_resp_err),
      .o_wr_req_fault     (wr_req_fault),
      .o_wr_req_pass      (wr_req_pass),
      .i_rd_req_valid     (rd_req_valid),
      .o_rd_req_ready     (rd_req_ready),
      .i_rd_req           (rd_req),
      .o_rd_data_valid    (rd_data_valid),
      .o_rd_data          (rd_data),
      .o_rd_last          (rd_last),
      .o_rd_err           (rd_err),
      .o_rd_req_fault     (rd_req_fault),
      .o_rd_req_pass      (rd_req_pass),
      .i_window           (window),
      .i_window_en        (window_en),
      .o_owner_fault      (owner_fault),
      .o_owner_fault_cause(owner_fault_cause),
      .o_m_axi_awvalid    (o_m_axi_awvalid),
      .i_m_axi_awready    (i_m_axi_awready),
      .o_m_axi_awid       (o_m_axi_awid),
      .o_m_axi_awaddr     (o_m_axi_awaddr),
      .o_m_axi_awlen      (o_m_axi_awlen),
      .o_m_axi_awsize     (o_m_axi_awsize),
      .o_m_axi_awburst    (o_m_axi_awburst),
      .o_m_axi_wvalid     (o_m_axi_wvalid),
      .i_m_axi_wready     (i_m_axi_wready),
      .o_m_axi_wdata      (o_m_axi_wdata),
      .o_m_axi_wstrb      (o_m_axi_wstrb),
      .o_m_axi_wlast      (o_m_axi_wlast),
      .i_m_axi_bvalid     (i_m_axi_bvalid),
      .o_m_axi_bready     (o_m_axi_bready),
      .i_m_axi_bid        (i_m_axi_bid),
      .i_m_axi_bresp      (i_m_axi_bresp),
      .o_m_axi_arvalid    (o_m_axi_arvalid),
      .i_m_axi_arready    (i_m_axi_arready),
      .o_m_axi_arid       (o_m_axi_arid),
      .o_m_axi_araddr     (o_m_axi_araddr),
      .o_m_axi_arlen      (o_m_axi_arlen),
      .o_m_axi_arsize     (o_m_axi_arsize),
      .o_m_axi_arburst    (o_m_axi_arburst),
      .i_m_axi_rvalid     (i_m_axi_rvalid),
      .o_m_axi_rready     (o_m_axi_rready),
      .i_m_axi_rid        (i_m_axi_rid),
      .i_m_axi_rdata      (i_m_axi_rdata),
      .i_m_axi_rresp      (i_m_axi_rresp),
      .i_m_axi_rlast      (i_m_axi_rlast)
  );

  // Detector and integrator
  cor_detect u_detect (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_valid       (fft_valid),
      .i_beat        (fft_beat),
      .i_inst_cfg    (inst_cfg),
      .i_inst_state  (inst_state),
      .i_inst_restart(inst_restart),
      .o_inst_restart(search_restart),
      .i_chan_epoch  (chan_epoch),
      .o_pow_valid   (pow_valid),
      .o_pow         (pow),
      .o_excise_event(excise_event),
      .o_start_frame (start_frame)
  );

  // Normalizers and filterbank ring writers
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_normalize
    cor_normalize #(
        .INST(inst)
    ) u_normalize (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_pow_valid    (pow_valid[inst]),
        .i_pow          (pow[inst]),
        .i_cfg          (inst_cfg[inst]),
        .i_state        (inst_state[inst]),
        .i_restart      (search_restart[inst]),
        .o_wr_req_valid (wr_req_valid[1+inst]),
        .i_wr_req_ready (wr_req_ready[1+inst]),
        .o_wr_req       (wr_req[1+inst]),
        .o_wr_data_valid(wr_data_valid[1+inst]),
        .i_wr_data_ready(wr_data_ready[1+inst]),
        .o_wr_data      (wr_data[1+inst]),
        .i_wr_resp_valid(wr_resp_valid[1+inst]),
        .i_wr_resp_err  (wr_resp_err[1+inst]),
        .i_wr_req_fault (wr_req_fault[1+inst]),
        .o_ring_samples (ring_samples[inst]),
        .i_oldest_sample(oldest_sample[inst]),
        .o_overrun      (overrun[inst]),
        .i_fetch_busy   (fetch_busy[inst]),
        .i_sk_req_valid (sk_req_valid),
        .i_sk_req       (sk_req),
        .o_sk_flags     (sk_inst_flags[inst]),
        .o_sk_flag_event(sk_flag_event[inst])
    );
  end

  // Merge the instances' flag words, only the addressed one is non-zero
  always_comb begin
    sk_flags = '0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      sk_flags = sk_flags | sk_inst_flags[inst];
    end
  end

  // Dedispersion engine
  cor_dedisp u_dedisp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .i_inst_cfg          (inst_cfg),
      .i_inst_state        (inst_state),
      .i_inst_restart      (search_restart),
      .i_inst_load         (inst_load),
      .i_chan_active       (chan_active),
      .i_delay_wr_valid    (delay_wr_valid),
      .i_delay_wr_addr     (delay_wr_addr),
      .i_delay_wr_data     (delay_wr_data),
      .o_delay_hold        (delay_hold),
      .i_ring_samples      (ring_samples),
      .o_oldest_sample     (oldest_sample),
      .o_rd_req_valid      (rd_req_valid[RD_FETCH]),
      .i_rd_req_ready      (rd_req_ready[RD_FETCH]),
      .o_rd_req            (rd_req[RD_FETCH]),
      .i_rd_data_valid     (rd_data_valid[RD_FETCH]),
      .i_rd_data           (rd_data),
      .i_rd_last           (rd_last[RD_FETCH]),
      .i_rd_err            (rd_err[RD_FETCH]),
      .i_rd_req_fault      (rd_req_fault[RD_FETCH]),
      .i_rd_req_pass       (rd_req_pass[RD_FETCH]),
      .o_tree_rd_req_valid (rd_req_valid[RD_TREE]),
      .i_tree_rd_req_ready (rd_req_ready[RD_TREE]),
      .o_tree_rd_req       (rd_req[RD_TREE]),
      .i_tree_rd_data_valid(rd_data_valid[RD_TREE]),
      .i_tree_rd_data      (rd_data),
      .i_tree_rd_last      (rd_last[RD_TREE]),
      .i_tree_rd_err       (rd_err[RD_TREE]),
      .i_tree_rd_req_fault (rd_req_fault[RD_TREE]),
      .i_tree_rd_req_pass  (rd_req_pass[RD_TREE]),
      .o_tree_wr_req_valid (wr_req_valid[WR_TREE]),
      .i_tree_wr_req_ready (wr_req_ready[WR_TREE]),
      .o_tree_wr_req       (wr_req[WR_TREE]),
      .o_tree_wr_data_valid(wr_data_valid[WR_TREE]),
      .i_tree_wr_data_ready(wr_data_ready[WR_TREE]),
      .o_tree_wr_data      (wr_data[WR_TREE]),
      .i_tree_wr_resp_valid(wr_resp_valid[WR_TREE]),
      .i_tree_wr_resp_err  (wr_resp_err[WR_TREE]),
      .i_tree_wr_req_fault (wr_req_fault[WR_TREE]),
      .i_tree_wr_req_pass  (wr_req_pass[WR_TREE]),
      .o_plan_fault_valid  (engine_plan_fault_valid),
      .o_plan_fault        (engine_plan_fault),
      .o_tree_sat_valid    (engine_sat_valid),
      .o_tree_sat_inst     (engine_sat_inst),
      .o_tree_sat_count    (engine_sat_count),
      .o_sk_req_valid      (sk_req_valid),
      .o_sk_req            (sk_req),
      .i_sk_flags          (sk_flags),
      .o_drain_valid       (drain_valid),
      .i_drain_ready       (drain_ready),
      .o_drain             (drain),
      .o_block_done        (block_done),
      .o_fetch_busy        (fetch_busy),
      .o_block_start       (block_start),
      .o_block_cfg         (block_cfg)
  );

  // Give the boxcar stage and the sifter the block settings that the engine
  // started the block with, and the live memory window and decimation
  always_comb begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      search_cfg[inst] = inst_cfg[inst];
      search_cfg[inst].ndm = block_cfg[inst].ndm;
      search_cfg[inst].dm0 = block_cfg[inst].dm0;
      search_cfg[inst].dm_step = block_cfg[inst].dm_step;
      search_cfg[inst].snr_thresh = block_cfg[inst].snr_thresh;
      search_cfg[inst].box_shift = block_cfg[inst].box_shift;
      search_cfg[inst].warmup = block_cfg[inst].warmup;
      search_cfg[inst].dm_tol = block_cfg[inst].dm_tol;
      search_cfg[inst].time_tol = block_cfg[inst].time_tol;
      search_cfg[inst].width_tol = block_cfg[inst].width_tol;
      search_cfg[inst].block_quota = block_cfg[inst].block_quota;
      search_cfg[inst].dump_thresh = block_cfg[inst].dump_thresh;
    end
  end

  // Boxcar detection
  cor_boxcar u_boxcar (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_drain_valid  (drain_valid),
      .o_drain_ready  (drain_ready),
      .i_drain        (drain),
      .i_inst_cfg     (search_cfg),
      .i_inst_restart (search_restart),
      .i_inst_state   (inst_state),
      .i_block_start  (block_start),
      .i_chan_active  (chan_active),
      .o_rd_req_valid (rd_req_valid[RD_HIST]),
      .i_rd_req_ready (rd_req_ready[RD_HIST]),
      .o_rd_req       (rd_req[RD_HIST]),
      .i_rd_data_valid(rd_data_valid[RD_HIST]),
      .i_rd_data      (rd_data),
      .i_rd_last      (rd_last[RD_HIST]),
      .i_rd_err       (rd_err[RD_HIST]),
      .i_rd_req_fault (rd_req_fault[RD_HIST]),
      .o_wr_req_valid (wr_req_valid[WR_HIST]),
      .i_wr_req_ready (wr_req_ready[WR_HIST]),
      .o_wr_req       (wr_req[WR_HIST]),
      .o_wr_data_valid(wr_data_valid[WR_HIST]),
      .i_wr_data_ready(wr_data_ready[WR_HIST]),
      .o_wr_data      (wr_data[WR_HIST]),
      .i_wr_resp_valid(wr_resp_valid[WR_HIST]),
      .i_wr_resp_err  (wr_resp_err[WR_HIST]),
      .i_wr_req_fault (wr_req_fault[WR_HIST]),
      .o_event_valid  (event_valid),
      .o_event        (peak_event)
  );

  // Candidate sifter and queues
  cor_sifter u_sifter (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_event_valid     (event_valid),
      .i_event           (peak_event),
      .i_inst_cfg        (search_cfg),
      .i_inst_restart    (search_restart),
      .i_block_start     (block_start),
      .o_cand_level      (cand_level),
      .o_cand_head       (cand_head),
      .i_cand_pop        (cand_pop),
      .o_cand_event      (cand_event),
      .o_quota_drop_event(quota_drop_event),
      .o_queue_drop_event(queue_drop_event),
      .o_trig_valid      (trig_valid),
      .i_trig_ready      (trig_ready),
      .o_trig            (trig),
      .o_trig_drop_event (trig_drop_event)
  );

  // Memory windows and instance faults
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_window
    assign window[inst] = inst_cfg[inst].window;
    assign window_en[inst] = (inst_state[inst] != INST_IDLE);
    assign inst_fault[inst] = owner_fault[inst] || overrun[inst];
    assign inst_fault_cause[inst] = overrun[inst] ? FAULT_OVERRUN : owner_fault_cause[inst];

    // Plan faults and saturated tree sums of the engine, by instance
    assign plan_fault[inst] = engine_plan_fault_valid && (engine_plan_fault.inst == INST_W'(inst));
    assign plan_rule[inst] = engine_plan_fault.rule;
    assign plan_entry[inst] = engine_plan_fault.entry;
    assign tree_sat_count[inst] = (engine_sat_valid && engine_sat_inst == INST_W'(inst)) ?
        SAT_INC_W'(engine_sat_count) : '0;
  end
  assign window[OWNER_RING_IDX] = ring_window;
  assign window_en[OWNER_RING_IDX] = ring_enable || ring_running;

  assign ring_fault = ring_writer_fault || owner_fault[OWNER_RING_IDX];

`ifndef SYNTHESIS
  // Check every port handshake
  cor_top_checks u_checks (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_chan_tvalid   (o_chan_tvalid),
      .i_chan_tready   (i_chan_tready),
      .i_chan_tdata    (o_chan_tdata),
      .i_chan_tlast    (o_chan_tlast),
      .i_chan_tuser    (o_chan_tuser),
      .i_dump_tvalid   (o_dump_tvalid),
      .i_dump_tready   (i_dump_tready),
      .i_dump_tdata    (o_dump_tdata),
      .i_dump_tkeep    (o_dump_tkeep),
      .i_dump_tlast    (o_dump_tlast),
      .i_dump_tuser    (o_dump_tuser),
      .i_dump_tid      (o_dump_tid),
      .i_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .i_m_axi_awid    (o_m_axi_awid),
      .i_m_axi_awaddr  (o_m_axi_awaddr),
      .i_m_axi_awlen   (o_m_axi_awlen),
      .i_m_axi_awsize  (o_m_axi_awsize),
      .i_m_axi_awburst (o_m_axi_awburst),
      .i_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .i_m_axi_wdata   (o_m_axi_wdata),
      .i_m_axi_wstrb   (o_m_axi_wstrb),
      .i_m_axi_wlast   (o_m_axi_wlast),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .i_m_axi_bready  (o_m_axi_bready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp),
      .i_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .i_m_axi_arid    (o_m_axi_arid),
      .i_m_axi_araddr  (o_m_axi_araddr),
      .i_m_axi_arlen   (o_m_axi_arlen),
      .i_m_axi_arsize  (o_m_axi_arsize),
      .i_m_axi_arburst (o_m_axi_arburst),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .i_m_axi_rready  (o_m_axi_rready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .i_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .i_s_axil_wready (o_s_axil_wready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_bresp  (o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .i_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .i_s_axil_rdata  (o_s_axil_rdata),
      .i_s_axil_rresp  (o_s_axil_rresp)
  );
`endif

endmodule
