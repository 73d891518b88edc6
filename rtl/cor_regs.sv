// Control and status registers

module cor_regs
  import cor_pkg::*;
  import cor_regs_pkg::*;
  import cor_tree_pkg::*;
#(
    // Accept tree mode commits, which a build without the tree executor refuses
    parameter bit TREE_ENABLE = 1'b0
) (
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

    // Instances
    output cor_inst_cfg_t o_inst_cfg[NUM_INST],
    output cor_inst_state_e o_inst_state[NUM_INST],
    output logic [NUM_INST-1:0] o_inst_restart,
    input logic [NUM_INST-1:0] i_inst_fault,
    input cor_fault_e i_inst_fault_cause[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_plan_fault,
    input cor_plan_rule_e i_inst_plan_rule[NUM_INST],
    input logic [ENTRY_IDX_W-1:0] i_inst_plan_entry[NUM_INST],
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
    input logic [TIME_W-1:0] i_ring_samples[NUM_INST],

    // Triggers, pins and dumps
    input cor_trig_refuse_e i_trig_refuse_reason[NUM_INST],
    input logic [NUM_INST-1:0] i_span_busy,
    input logic [SEG_CNT_W-1:0] i_token_level[NUM_INST],
    input logic [NUM_INST-1:0] i_dump_event,
    input logic [NUM_INST-1:0] i_dump_done_event,
    input logic [NUM_INST-1:0] i_sk_flag_event,
    input logic [SAT_INC_W-1:0] i_tree_sat_count[NUM_INST],

    // Interrupts
    output logic [NUM_INST-1:0] o_irq_inst,
    output logic o_irq_global
);

  localparam int GROUP_W = 8;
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
  logic rd_hold_nxt;
  logic [AXIL_ADDR_W-1:0] wr_word;
  logic [AXIL_ADDR_W-1:0] rd_word;
  logic wr_global;
  logic rd_global;
  logic [NUM_INST-1:0] wr_inst;
  logic [NUM_INST-1:0] rd_inst;
  logic gw_valid;
  logic global_hold;
  logic [AXIL_DATA_W-1:0] global_rd_data;

  // Instance groups and admission
  logic [AXIL_DATA_W-1:0] inst_rd_data[NUM_INST];
  logic [NUM_INST-1:0] inst_push;
  logic push_valid;
  logic [2:0] push_id;
  cor_inst_cfg_t inst_shadow[NUM_INST];
  cor_inst_cfg_t inst_held[NUM_INST];
  logic [AXIL_DATA_W-1:0] inst_load[NUM_INST];
  logic [NUM_INST-1:0] inst_done;
  logic chan_done;
  logic ring_done;
  logic admit_accept;
  cor_commit_e admit_result;
  logic [AXIL_DATA_W-1:0] admit_load;

  // Mode and ring requests
  logic chan_take;
  logic ring_take;
  cor_mode_e chan_mode;
  cor_mode_e chan_new_mode;
  logic ring_enable;
  logic [SEG_LOG2_W-1:0] ring_seg_log2;
  logic [SEG_CNT_W-1:0] ring_nseg;
  logic epoch_change;

  // Candidate pops
  logic pop_write;
  logic [SETTLE_W-1:0] pop_settle_r;
  logic [SETTLE_W-1:0] pop_settle_nxt;

  // Ignore protection, strobes and byte offsets because every access is a full word
  logic unused_ok;
  assign unused_ok = ^{
    i_s_axil_awprot,
    i_s_axil_arprot,
    i_s_axil_wstrb,
    wr_addr[1:0],
    rd_addr[1:0]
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
      .i_rd_hold(rd_hold),
      .i_rd_hold_nxt(rd_hold_nxt)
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
  assign gw_valid = wr_valid && wr_global;

  // Hold a write that would disturb a commit or a pop in progress
  assign wr_hold = wr_global ? global_hold :
      ((wr_word[GROUP_W-1:0] == INST_CAND_POP) && (pop_settle_r != '0));

  // Hold reads and the next pop until a pop has reached the head registers.
  // CAND_LEVEL and CAND_HEAD0..3 show the new head from the second clock
  // after the pop's write response is raised, and a read that arrives
  // earlier waits for it, so no read after the response sees the old head.
  assign pop_write = wr_valid && (|wr_inst) && (wr_word[GROUP_W-1:0] == INST_CAND_POP);

  always_comb begin
    pop_settle_nxt = pop_settle_r;
    if (pop_write) begin
      pop_settle_nxt = POP_SETTLE;
    end else if (pop_settle_r != '0) begin
      pop_settle_nxt = pop_settle_r - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_settle_r <= '0;
    end else begin
      pop_settle_r <= pop_settle_nxt;
    end
  end

  // The port's read ready is a register, so it is given the hold of the
  // next clock
  assign rd_hold = (pop_settle_r != '0);
  assign rd_hold_nxt = (pop_settle_nxt != '0);

  // Global registers
  cor_regs_global u_global (
      .clk(clk),
      .rst_n(rst_n),
      .i_wr_valid(gw_valid),
      .i_wr_word(wr_word),
      .i_wr_data(wr_data),
      .o_wr_hold(global_hold),
      .i_rd_word(rd_word),
      .o_rd_data(global_rd_data),
      .o_chan_shadow(o_chan_shadow),
      .o_chan_commit(o_chan_commit),
      .i_chan_commit_done(i_chan_commit_done),
      .i_chan_pending(i_chan_pending),
      .i_chan_active(i_chan_active),
      .i_epoch(i_epoch),
      .i_invalid_active(i_invalid_active),
      .o_epoch_change(epoch_change),
      .o_coef_wr_valid(o_coef_wr_valid),
      .o_coef_wr_addr(o_coef_wr_addr),
      .o_coef_wr_data(o_coef_wr_data),
      .o_coef_wr_mode(o_coef_wr_mode),
      .o_gain_wr_valid(o_gain_wr_valid),
      .o_gain_wr_addr(o_gain_wr_addr),
      .o_gain_wr_data(o_gain_wr_data),
      .o_delay_wr_valid(o_delay_wr_valid),
      .o_delay_wr_addr(o_delay_wr_addr),
      .o_delay_wr_data(o_delay_wr_data),
      .i_delay_hold(i_delay_hold),
      .i_gap_event(i_gap_event),
      .i_gap_exp(i_gap_exp),
      .i_gap_seen(i_gap_seen),
      .i_onepol_event(i_onepol_event),
      .i_pfb_sat_count(i_pfb_sat_count),
      .i_frame_event(i_frame_event),
      .i_fft_sat_stage(i_fft_sat_stage),
      .i_req_sat_count(i_req_sat_count),
      .i_frame_drop_event(i_frame_drop_event),
      .i_ring_drop_event(i_ring_drop_event),
      .i_ring_fault(i_ring_fault),
      .o_ring_window(o_ring_window),
      .o_ring_seg_log2(ring_seg_log2),
      .o_ring_nseg(ring_nseg),
      .o_ring_enable(ring_enable),
      .i_ring_running(i_ring_running),
      .i_ring_segment(i_ring_segment),
      .i_ring_slot(i_ring_slot),
      .o_chan_take(chan_take),
      .o_ring_take(ring_take),
      .o_chan_mode(chan_mode),
      .o_chan_new_mode(chan_new_mode),
      .i_chan_done(chan_done),
      .i_ring_done(ring_done),
      .i_admit_accept(admit_accept),
      .i_admit_result(admit_result),
      .o_irq_global(o_irq_global)
  );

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
        .o_held(inst_held[k]),
        .o_state(o_inst_state[k]),
        .o_restart(o_inst_restart[k]),
        .i_fault(i_inst_fault[k]),
        .i_fault_cause(i_inst_fault_cause[k]),
        .i_plan_fault(i_inst_plan_fault[k]),
        .i_plan_rule(i_inst_plan_rule[k]),
        .i_plan_entry(i_inst_plan_entry[k]),
        .i_epoch_change(epoch_change),
        .i_start_frame(i_start_frame[k]),
        .i_ring_samples(i_ring_samples[k]),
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
        .i_tree_sat_count(i_tree_sat_count[k]),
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

  cor_regs_admit #(
      .TREE_ENABLE(TREE_ENABLE)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .i_push_valid(push_valid),
      .i_push_id(push_id),
      .i_inst_shadow(inst_shadow),
      .i_inst_cfg(o_inst_cfg),
      .i_inst_held(inst_held),
      .i_inst_state(o_inst_state),
      .i_inst_load(inst_load),
      .i_inst_pinned(i_inst_pinned),
      .i_chan_active_mode(i_chan_active.mode),
      .i_chan_mode(chan_mode),
      .i_chan_new_mode(chan_new_mode),
      .i_ring_window(o_ring_window),
      .i_ring_enabled(ring_enable),
      .i_ring_seg_log2(ring_seg_log2),
      .i_ring_nseg(ring_nseg),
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
      rd_data = global_rd_data;
    end
  end

  // Pass admitted loads to the scheduler, every accepted load is below 2^LOAD_W
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      o_inst_load[k] = inst_load[k][LOAD_W-1:0];
    end
  end

  // Ring outputs
  assign o_ring_seg_log2 = ring_seg_log2;
  assign o_ring_nseg = ring_nseg;
  assign o_ring_enable = ring_enable;

`ifndef SYNTHESIS
  // At most one commit request per write
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({chan_take, ring_take, inst_push}));

  // No read is taken while a pop settles, and pops never overlap
  a_pop_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop_write |=> rd_hold [* 2]);
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop_write |=> !pop_write [* 2]);
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_cand_pop));
`endif

endmodule
