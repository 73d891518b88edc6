// Control register unit testbench

module tb_regs;
  import cor_pkg::*;
  import cor_regs_pkg::*;
  import cor_tree_pkg::*;
  import cor_tb_pkg::*;

  // The bench checks the tree rules, and the shipped setting under COR_TB_TREE_OFF
`ifdef COR_TB_TREE_OFF
  localparam bit TREE_ENABLE = 1'b0;
`else
  localparam bit TREE_ENABLE = 1'b1;
`endif

  localparam int PERIOD = 10;
  localparam int TIMEOUT = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // AXI4-Lite master
  logic awvalid = 1'b0;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [AXIL_DATA_W-1:0] wdata = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;

  // Channelizer side
  cor_chan_cfg_t chan_shadow;
  logic chan_commit;
  logic chan_commit_done = 1'b0;
  logic chan_pending = 1'b0;
  cor_chan_active_t chan_active = '0;
  logic [EPOCH_W-1:0] epoch = '0;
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

  // Events
  logic gap_event = 1'b0;
  logic [ADC_COUNT_W-1:0] gap_exp = '0;
  logic [ADC_COUNT_W-1:0] gap_seen = '0;
  logic onepol_event = 1'b0;
  logic [SAT_EVENT_W-1:0] pfb_sat_count = '0;
  logic frame_event = 1'b0;
  logic [NUM_SAT_STAGES-1:0] fft_sat_stage = '0;
  logic [SAT_EVENT_W-1:0] req_sat_count = '0;
  logic frame_drop_event = 1'b0;
  logic ring_drop_event = 1'b0;
  logic ring_fault = 1'b0;

  // Ring and instances
  cor_window_t ring_window;
  logic [SEG_LOG2_W-1:0] ring_seg_log2;
  logic [SEG_CNT_W-1:0] ring_nseg;
  logic ring_enable;
  logic ring_running = 1'b0;
  cor_inst_cfg_t inst_cfg[NUM_INST];
  cor_inst_state_e inst_state[NUM_INST];
  logic [NUM_INST-1:0] inst_restart;
  logic [NUM_INST-1:0] inst_fault = '0;
  cor_fault_e inst_fault_cause[NUM_INST];
  logic [NUM_INST-1:0] plan_fault = '0;
  cor_plan_rule_e plan_rule[NUM_INST];
  logic [ENTRY_IDX_W-1:0] plan_entry[NUM_INST];
  logic [SAT_INC_W-1:0] tree_sat_count[NUM_INST];
  logic [SEG_CNT_W-1:0] inst_pinned[NUM_INST];
  logic [LOAD_W-1:0] inst_load[NUM_INST];
  logic [NUM_INST-1:0] irq_inst;
  logic irq_global;

  // Search path
  logic [QUEUE_LEVEL_W-1:0] cand_level[NUM_INST];
  cor_cand_t cand_head[NUM_INST];
  logic [NUM_INST-1:0] cand_pop;
  logic [NUM_INST-1:0] cand_event = '0;
  logic [NUM_INST-1:0] excise_event = '0;
  logic [NUM_INST-1:0] quota_drop_event = '0;
  logic [NUM_INST-1:0] queue_drop_event = '0;
  logic [NUM_INST-1:0] trig_refused_event = '0;
  logic [NUM_INST-1:0] block_done = '0;
  logic [FRAME_W-1:0] start_frame[NUM_INST];
  logic [TIME_W-1:0] ring_samples[NUM_INST];

  // Triggers, pins and dumps
  cor_trig_refuse_e trig_refuse_reason[NUM_INST];
  logic [NUM_INST-1:0] span_busy = '0;
  logic [SEG_CNT_W-1:0] token_level[NUM_INST];
  logic [NUM_INST-1:0] dump_event = '0;
  logic [NUM_INST-1:0] dump_done_event = '0;
  logic [NUM_INST-1:0] sk_flag_event = '0;

  cor_regs #(
      .TREE_ENABLE(TREE_ENABLE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr(awaddr),
      .i_s_axil_awprot(3'b000),
      .i_s_axil_wvalid(wvalid),
      .o_s_axil_wready(wready),
      .i_s_axil_wdata(wdata),
      .i_s_axil_wstrb(4'hF),
      .o_s_axil_bvalid(bvalid),
      .i_s_axil_bready(bready),
      .o_s_axil_bresp(bresp),
      .i_s_axil_arvalid(arvalid),
      .o_s_axil_arready(arready),
      .i_s_axil_araddr(araddr),
      .i_s_axil_arprot(3'b000),
      .o_s_axil_rvalid(rvalid),
      .i_s_axil_rready(rready),
      .o_s_axil_rdata(rdata),
      .o_s_axil_rresp(rresp),
      .o_chan_shadow(chan_shadow),
      .o_chan_commit(chan_commit),
      .i_chan_commit_done(chan_commit_done),
      .i_chan_pending(chan_pending),
      .i_chan_active(chan_active),
      .i_epoch(epoch),
      .i_invalid_active(1'b0),
      .o_coef_wr_valid(coef_wr_valid),
      .o_coef_wr_addr(coef_wr_addr),
      .o_coef_wr_data(coef_wr_data),
      .o_coef_wr_mode(coef_wr_mode),
      .o_gain_wr_valid(gain_wr_valid),
      .o_gain_wr_addr(gain_wr_addr),
      .o_gain_wr_data(gain_wr_data),
      .o_delay_wr_valid(delay_wr_valid),
      .o_delay_wr_addr(delay_wr_addr),
      .o_delay_wr_data(delay_wr_data),
      .i_delay_hold(delay_hold),
      .i_gap_event(gap_event),
      .i_gap_exp(gap_exp),
      .i_gap_seen(gap_seen),
      .i_onepol_event(onepol_event),
      .i_pfb_sat_count(pfb_sat_count),
      .i_frame_event(frame_event),
      .i_fft_sat_stage(fft_sat_stage),
      .i_req_sat_count(req_sat_count),
      .i_frame_drop_event(frame_drop_event),
      .i_ring_drop_event(ring_drop_event),
      .i_ring_fault(ring_fault),
      .o_ring_window(ring_window),
      .o_ring_seg_log2(ring_seg_log2),
      .o_ring_nseg(ring_nseg),
      .o_ring_enable(ring_enable),
      .i_ring_running(ring_running),
      .i_ring_segment(10'h2A5),
      .i_ring_slot(32'h0),
      .o_inst_cfg(inst_cfg),
      .o_inst_state(inst_state),
      .o_inst_restart(inst_restart),
      .i_inst_fault(inst_fault),
      .i_inst_fault_cause(inst_fault_cause),
      .i_inst_plan_fault(plan_fault),
      .i_inst_plan_rule(plan_rule),
      .i_inst_plan_entry(plan_entry),
      .i_inst_pinned(inst_pinned),
      .o_inst_load(inst_load),
      .i_cand_level(cand_level),
      .i_cand_head(cand_head),
      .o_cand_pop(cand_pop),
      .i_cand_event(cand_event),
      .i_excise_event(excise_event),
      .i_quota_drop_event(quota_drop_event),
      .i_queue_drop_event(queue_drop_event),
      .i_trig_refused_event(trig_refused_event),
      .i_block_done(block_done),
      .i_start_frame(start_frame),
      .i_ring_samples(ring_samples),
      .i_trig_refuse_reason(trig_refuse_reason),
      .i_span_busy(span_busy),
      .i_token_level(token_level),
      .i_dump_event(dump_event),
      .i_dump_done_event(dump_done_event),
      .i_sk_flag_event(sk_flag_event),
      .i_tree_sat_count(tree_sat_count),
      .o_irq_inst(irq_inst),
      .o_irq_global(irq_global)
  );

  // Narrow counters to reach saturation and wrap within the run
  logic [7:0] narrow_sat;
  logic [7:0] narrow_wrap;

  cor_regs_counter #(
      .COUNT_W(8),
      .INC_W  (SAT_EVENT_W)
  ) u_narrow_sat (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(pfb_sat_count),
      .o_count(narrow_sat)
  );

  cor_regs_counter #(
      .COUNT_W (8),
      .INC_W   (SAT_EVENT_W),
      .SATURATE(1'b0)
  ) u_narrow_wrap (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(pfb_sat_count),
      .o_count(narrow_wrap)
  );

  // A narrow counter of the tree saturation width, fed like TREE_SAT_COUNT of instance 0
  logic [7:0] narrow_tree;

  cor_regs_counter #(
      .COUNT_W(8),
      .INC_W  (SAT_INC_W)
  ) u_narrow_tree (
      .clk(clk),
      .rst_n(rst_n),
      .i_inc(tree_sat_count[0]),
      .o_count(narrow_tree)
  );

  // Follow the narrow counters every clock, the events reach the count a clock after the port
  logic [SAT_EVENT_W-1:0] narrow_inc;
  int narrow_sat_ref;
  logic [7:0] narrow_wrap_ref;
  logic [SAT_INC_W-1:0] narrow_tree_inc;
  int narrow_tree_ref;
  bit narrow_tree_full = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      narrow_inc <= '0;
      narrow_sat_ref <= 0;
      narrow_wrap_ref <= '0;
      narrow_tree_inc <= '0;
      narrow_tree_ref <= 0;
    end else begin
      narrow_inc <= pfb_sat_count;
      narrow_sat_ref <= (narrow_sat_ref + narrow_inc > 255) ? 255 : narrow_sat_ref + narrow_inc;
      narrow_wrap_ref <= narrow_wrap_ref + 8'(narrow_inc);
      narrow_tree_inc <= tree_sat_count[0];
      narrow_tree_ref <= (narrow_tree_ref + narrow_tree_inc > 255) ? 255 :
          narrow_tree_ref + narrow_tree_inc;
      if (narrow_tree_ref == 255) narrow_tree_full <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && ((32'(narrow_sat) != narrow_sat_ref) || (narrow_wrap != narrow_wrap_ref))) begin
      fail($sformatf(
           "narrow counters %0d %0d, expected %0d %0d",
           narrow_sat,
           narrow_wrap,
           narrow_sat_ref,
           narrow_wrap_ref
           ));
    end
    if (rst_n && (32'(narrow_tree) != narrow_tree_ref)) begin
      fail($sformatf(
           "narrow tree saturation counter %0d, expected %0d", narrow_tree, narrow_tree_ref));
    end
  end

  cor_tb_rng rng;
  int errors = 0;
  longint cycle = 0;
  longint max_cycles = 2000000;

  // Report a failure and stop after a few
  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors >= 10) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
  end

  // Mode change stand-in: pending one clock after the commit, done after a set delay
  int mode_delay = 20;
  int mode_count = 0;
  int done_count = 0;
  int commit_count = 0;
  logic mode_busy = 1'b0;

  // The epoch and the active configuration follow the done after a set lag
  int epoch_lag = 0;
  int lag_count = 0;
  logic epoch_wait = 1'b0;
  cor_chan_active_t active_next = '0;

  function automatic cor_chan_active_t switched(input cor_chan_active_t active,
                                                input cor_chan_cfg_t shadow);
    switched = active;
    switched.mode = shadow.mode;
    switched.fft_scale = shadow.fft_scale;
    switched.coef_bank = active.coef_bank ^ shadow.swap_coef;
    switched.gain_bank = active.gain_bank ^ shadow.swap_gain;
    switched.delay_bank = active.delay_bank ^ shadow.swap_delay;
  endfunction
  logic mode_busy_d = 1'b0;
  logic epoch_bump = 1'b0;

  // Engine stand-in: after each epoch change the old streams hold delay writes
  // for a set lag, from the clock after the change as the engine's register does
  int engine_lag = 0;
  int engine_count = 0;
  logic delay_hold = 1'b0;
  logic [EPOCH_W-1:0] engine_epoch_r = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_hold <= 1'b0;
      engine_count <= 0;
      engine_epoch_r <= '0;
    end else begin
      engine_epoch_r <= epoch;
      if (epoch != engine_epoch_r && engine_lag > 0) begin
        delay_hold   <= 1'b1;
        engine_count <= engine_lag;
      end else if (engine_count > 1) begin
        engine_count <= engine_count - 1;
      end else begin
        delay_hold   <= 1'b0;
        engine_count <= 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_pending <= 1'b0;
      chan_commit_done <= 1'b0;
      mode_busy <= 1'b0;
      mode_busy_d <= 1'b0;
      commit_count <= 0;
      chan_active <= '0;
      epoch <= '0;
      epoch_wait <= 1'b0;
    end else begin
      chan_commit_done <= 1'b0;
      mode_busy_d <= mode_busy;
      if (epoch_bump) epoch <= epoch + 1'b1;
      if (epoch_wait) begin
        if (lag_count <= 1) begin
          epoch_wait <= 1'b0;
          epoch <= epoch + 1'b1;
          chan_active <= active_next;
        end else begin
          lag_count <= lag_count - 1;
        end
      end
      if (chan_commit) begin
        if (mode_busy) fail("mode commit while the previous one is pending");
        mode_busy <= 1'b1;
        chan_pending <= 1'b1;
        mode_count <= mode_delay;
        commit_count <= commit_count + 1;
      end else if (chan_pending) begin
        if (mode_count <= 1) begin
          chan_pending <= 1'b0;
          chan_commit_done <= 1'b1;
          mode_busy <= 1'b0;
          done_count <= done_count + 1;
          if (epoch_lag == 0) begin
            epoch <= epoch + 1'b1;
            chan_active <= switched(chan_active, chan_shadow);
          end else begin
            epoch_wait  <= 1'b1;
            lag_count   <= epoch_lag;
            active_next <= switched(chan_active, chan_shadow);
          end
        end else begin
          mode_count <= mode_count - 1;
        end
      end
    end
  end

  // Candidate queue stand-in. A candidate is shown once it has reached the
  // head, after a random delay, and a pop takes effect in the next clock.
  cor_cand_t cand_q[NUM_INST][$];
  longint cand_ready_q[NUM_INST][$];
  int pop_count[NUM_INST];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_INST; k++) begin
        cand_q[k].delete();
        cand_ready_q[k].delete();
        pop_count[k]  <= 0;
        cand_level[k] <= '0;
        cand_head[k]  <= '0;
      end
    end else begin
      for (int k = 0; k < NUM_INST; k++) begin
        if (cand_pop[k]) begin
          if (cand_level[k] == '0) begin
            fail($sformatf("pop of instance %0d while its queue shows no candidate", k));
          end else begin
            void'(cand_q[k].pop_front());
            void'(cand_ready_q[k].pop_front());
            pop_count[k] <= pop_count[k] + 1;
          end
        end
        if ((cand_q[k].size() > 0) && (cand_ready_q[k][0] <= cycle)) begin
          cand_level[k] <= QUEUE_LEVEL_W'(cand_q[k].size());
          cand_head[k]  <= cand_q[k][0];
        end else begin
          cand_level[k] <= '0;
          cand_head[k]  <= '0;
        end
      end
    end
  end

  // Every instance running across an epoch change restarts in the next clock
  logic [EPOCH_W-1:0] epoch_seen;
  logic epoch_moved;
  logic [NUM_INST-1:0] running_seen;
  int epoch_restarts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_seen   <= '0;
      epoch_moved  <= 1'b0;
      running_seen <= '0;
    end else begin
      int restarted;
      restarted = 0;
      for (int k = 0; k < NUM_INST; k++) begin
        if (epoch_moved && running_seen[k] && (inst_state[k] == INST_RUNNING)) begin
          if (!inst_restart[k]) begin
            fail($sformatf("instance %0d not restarted in the clock after the epoch change", k));
          end
          restarted++;
        end
        running_seen[k] <= (inst_state[k] == INST_RUNNING);
      end
      epoch_restarts <= epoch_restarts + restarted;
      epoch_moved <= (epoch != epoch_seen);
      epoch_seen <= epoch;
    end
  end

  // Port monitors
  int restart_count[NUM_INST];
  int coef_count = 0;
  int gain_count = 0;
  int delay_count = 0;
  logic [COEF_ADDR_W-1:0] coef_last_addr;
  logic [COEF_W-1:0] coef_last_data;
  cor_mode_e coef_last_mode;
  logic [CHAN_W-1:0] gain_last_addr;
  logic [GAIN_W-1:0] gain_last_data;
  logic [CHAN_W-1:0] delay_last_addr;
  logic [UFRAC_W-1:0] delay_last_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_INST; k++) restart_count[k] <= 0;
      coef_count  <= 0;
      gain_count  <= 0;
      delay_count <= 0;
    end else begin
      for (int k = 0; k < NUM_INST; k++) begin
        if (inst_restart[k]) restart_count[k] <= restart_count[k] + 1;
      end
      if ((coef_wr_valid || gain_wr_valid || delay_wr_valid) && mode_busy && mode_busy_d) begin
        fail("table write while a mode change is pending");
      end
      if (coef_wr_valid) begin
        coef_count <= coef_count + 1;
        coef_last_addr <= coef_wr_addr;
        coef_last_data <= coef_wr_data;
        coef_last_mode <= coef_wr_mode;
      end
      if (gain_wr_valid) begin
        gain_count <= gain_count + 1;
        gain_last_addr <= gain_wr_addr;
        gain_last_data <= gain_wr_data;
      end
      if (delay_wr_valid) begin
        delay_count <= delay_count + 1;
        delay_last_addr <= delay_wr_addr;
        delay_last_data <= delay_wr_data;
      end
    end
  end

  // Present an address and data with random delays, then take the response
  task automatic axi_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    int aw_delay = rng.chance(30) ? rng.range(1, 3) : 0;
    int w_delay = rng.chance(30) ? rng.range(1, 3) : 0;
    int waited = 0;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      awvalid = !aw_done && (waited >= aw_delay);
      awaddr  = addr;
      wvalid  = !w_done && (waited >= w_delay);
      wdata   = data;
      #1;
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      @(posedge clk);
      aw_done |= aw_fire;
      w_done |= w_fire;
      if (++waited > TIMEOUT) begin
        fail($sformatf("write %04h not accepted", addr));
        return;
      end
    end
    waited = 0;
    do begin
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      bready  = rng.chance(75);
      #1;
      b_fire = bvalid && bready;
      if (b_fire && (bresp != RESP_OKAY)) fail($sformatf("write %04h response %0d", addr, bresp));
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail($sformatf("write %04h got no response", addr));
        return;
      end
    end while (!b_fire);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data);
    bit ar_fire;
    bit r_fire;
    int ar_delay = rng.chance(30) ? rng.range(1, 3) : 0;
    int waited = 0;
    data = 'x;
    do begin
      @(negedge clk);
      arvalid = (waited >= ar_delay);
      araddr  = addr;
      #1;
      ar_fire = arvalid && arready;
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail($sformatf("read %04h not accepted", addr));
        return;
      end
    end while (!ar_fire);
    waited = 0;
    do begin
      @(negedge clk);
      arvalid = 1'b0;
      rready  = rng.chance(75);
      #1;
      r_fire = rvalid && rready;
      if (r_fire) begin
        data = rdata;
        if (rresp != RESP_OKAY) fail($sformatf("read %04h response %0d", addr, rresp));
      end
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail($sformatf("read %04h got no data", addr));
        return;
      end
    end while (!r_fire);
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Every ready and valid output low
  task automatic check_quiet(string when);
    if (awready || wready || arready || bvalid || rvalid) begin
      fail($sformatf(
           "%s: aw %b w %b ar %b b %b r %b", when, awready, wready, arready, bvalid, rvalid));
    end
  endtask

  // Value of an observed port
  function automatic longint unsigned observe(int what, int index);
    unique case (what)
      0:  return commit_count;
      1:  return restart_count[index];
      2:  return ring_enable;
      3:  return irq_global;
      4:  return irq_inst;
      6:  return coef_count;
      7:  return coef_last_addr;
      8:  return coef_last_data;
      9:  return coef_last_mode;
      10: return 64'(gain_count);
      11: return 64'(gain_last_addr);
      12: return 64'(gain_last_data);
      13: return 64'(delay_count);
      14: return 64'(delay_last_addr);
      15: return 64'(delay_last_data);
      16: return 64'(inst_state[index]);
      17: return 64'(inst_cfg[index].ndm);
      18: return 64'(inst_cfg[index].nt);
      19: return 64'(inst_cfg[index].nf);
      20: return 64'(inst_cfg[index].window.base[31:0]);
      21: return 64'(inst_cfg[index].pin_quota);
      22: return 64'(ring_window.base >> 16);
      23: return 64'(ring_window.size);
      24: return 64'(ring_nseg);
      25: return 64'(ring_seg_log2);
      26: return 64'(chan_shadow.mode);
      27: return 64'(inst_load[index]);
      28: return 64'(pop_count[index]);
      29: return 64'(epoch_restarts);
      30: return 64'(inst_cfg[index].tree.tree);
      31: return 64'(inst_cfg[index].tree.chans);
      32: return 64'(inst_cfg[index].tree.entries);
      33: return 64'(inst_cfg[index].tree.plan_offset);
      34: return 64'(inst_cfg[index].tree.state_offset);
      35: return 64'(narrow_tree_full);
      default: begin
        fail($sformatf("unknown observation %0d", what));
        return 0;
      end
    endcase
  endfunction

  // Reads and writes with every valid held, one per clock
  task automatic back_to_back(int count);
    logic [AXIL_DATA_W-1:0] expect_q[$];
    int coef_start;
    int b_seen = 0;
    axi_write(REG_SCRATCH, 32'h600D_F00D);
    for (int k = 0; k <= count; k++) begin
      @(negedge clk);
      arvalid = (k < count);
      araddr  = (k % 2 == 0) ? REG_SCRATCH : REG_ID;
      rready  = 1'b1;
      #1;
      if (k > 0) begin
        if (!rvalid || (rdata != expect_q.pop_front())) fail($sformatf("back-to-back read %0d", k));
      end
      if (k < count) begin
        if (!arready) fail($sformatf("dead clock before read %0d", k));
        expect_q.push_back((k % 2 == 0) ? 32'h600D_F00D : ID_VALUE);
      end
      @(posedge clk);
    end
    @(negedge clk);
    rready = 1'b0;

    coef_start = coef_count;
    axi_write(REG_COEF_ADDR, 0);
    for (int k = 0; k < count + 2; k++) begin
      @(negedge clk);
      awvalid = (k < count);
      wvalid  = (k < count);
      awaddr  = REG_COEF_DATA;
      wdata   = 32'(k * 3 + 1);
      bready  = 1'b1;
      #1;
      if ((k < count) && !(awready && wready)) fail($sformatf("dead clock before write %0d", k));
      if (bvalid) b_seen++;
      @(posedge clk);
    end
    @(negedge clk);
    bready = 1'b0;
    repeat (2) @(posedge clk);
    if (b_seen != count) fail($sformatf("back-to-back writes: %0d responses", b_seen));

    // Repeat with a stalling response channel, every write still answered once
    b_seen = 0;
    for (int k = 0, sent = 0; (sent < count) || (b_seen < count); k++) begin
      bit fire;
      @(negedge clk);
      awvalid = (sent < count);
      wvalid  = (sent < count);
      awaddr  = REG_COEF_DATA;
      wdata   = 32'((count + sent) * 3 + 1);
      bready  = rng.chance(50);
      #1;
      fire = awvalid && awready && wready;
      if (bvalid && bready) b_seen++;
      @(posedge clk);
      if (fire) sent++;
      if (k > 20 * count) begin
        fail("back-to-back writes with stalls did not finish");
        break;
      end
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    if (bvalid) fail("extra write response");
    @(negedge clk);
    bready = 1'b0;
    count  = 2 * count;
    if ((coef_count - coef_start != count) || (coef_last_addr != COEF_ADDR_W'(count - 1)) ||
        (coef_last_data != COEF_W'((count - 1) * 3 + 1))) begin
      fail($sformatf(
           "back-to-back writes: %0d stored, last %0h", coef_count - coef_start, coef_last_data));
    end
    slot_limits();
  endtask

  // Fill the write and read slots while the responses wait. Each clock the
  // response ready is raised and lowered again before the edge, and the
  // ready outputs must not follow it.
  task automatic slot_limits();
    localparam logic [AXIL_DATA_W-1:0] SLOT_BASE = 32'h5107_0000;
    localparam int WRITES_TAKEN = 3;
    localparam int READS_TAKEN = 2;
    int writes = 0;
    int reads = 0;
    int answers = 0;
    bit aw_seen;
    bit w_seen;
    bit ar_seen;
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      awvalid = 1'b1;
      wvalid  = 1'b1;
      awaddr  = REG_SCRATCH;
      wdata   = SLOT_BASE + 32'(writes);
      bready  = 1'b0;
      #1;
      aw_seen = awready;
      w_seen  = wready;
      bready  = 1'b1;
      #1;
      if ((awready != aw_seen) || (wready != w_seen)) fail("write ready follows bready");
      bready = 1'b0;
      #1;
      if (awready != wready) fail("write address and data slots differ");
      if (awready && wready) writes++;
      @(posedge clk);
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    if (writes != WRITES_TAKEN) fail($sformatf("%0d writes taken behind a held response", writes));
    bready = 1'b1;
    repeat (8) begin
      #1;
      if (bvalid) answers++;
      @(posedge clk);
      @(negedge clk);
    end
    bready = 1'b0;
    if (answers != WRITES_TAKEN) fail($sformatf("%0d responses to %0d writes", answers, writes));

    answers = 0;
    for (int k = 0; k < 5; k++) begin
      @(negedge clk);
      arvalid = 1'b1;
      araddr  = REG_SCRATCH;
      rready  = 1'b0;
      #1;
      ar_seen = arready;
      rready  = 1'b1;
      #1;
      if (arready != ar_seen) fail("read ready follows rready");
      rready = 1'b0;
      #1;
      if (arready) reads++;
      @(posedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
    if (reads != READS_TAKEN) fail($sformatf("%0d reads taken behind a held response", reads));
    rready = 1'b1;
    repeat (6) begin
      #1;
      if (rvalid) begin
        answers++;
        if (rdata != SLOT_BASE + 32'(WRITES_TAKEN - 1)) fail($sformatf("slot read %0h", rdata));
      end
      @(posedge clk);
      @(negedge clk);
    end
    rready = 1'b0;
    if (answers != READS_TAKEN) fail($sformatf("%0d responses to %0d reads", answers, reads));
    $display("slots took %0d writes and %0d reads behind held responses", writes, reads);
  endtask

  // Stores of the tables a held write goes to: coefficients, or gain and delay
  function automatic int held_store_count(input int kind);
    return (kind != HELD_MODE) ? gain_count + delay_count : coef_count;
  endfunction

  // Table data write that must wait, for the mode change to take effect
  // (coefficients), for the epoch to change after it (gain and delay), or for
  // the engine to take the new delay bank after the epoch (delay)
  localparam int HELD_MODE = 0;
  localparam int HELD_EPOCH = 1;
  localparam int HELD_ENGINE = 2;

  task automatic held_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                            input int kind);
    string label = (kind == HELD_ENGINE) ? "engine-held write" :
        (kind == HELD_EPOCH) ? "epoch-held write" : "held write";
    logic [EPOCH_W-1:0] epoch_start = epoch;
    int done_start = done_count;
    int store_start = held_store_count(kind);
    int waited = 0;
    bit aw_fire;
    bit w_fire;
    if (kind == HELD_EPOCH && !epoch_wait)
      fail("epoch-held write issued outside the wait for the epoch");
    if (kind == HELD_MODE && !mode_busy) fail("held write issued without a pending mode change");
    if (kind == HELD_ENGINE && !delay_hold)
      fail("engine-held write issued outside the engine's hold");
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = addr;
    wdata   = data;
    bready  = 1'b1;
    #1;
    aw_fire = awready;
    w_fire  = wready;
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    if (!(aw_fire && w_fire)) fail($sformatf("%s not taken into the slave", label));

    // Wait for the response, which must not come before the table may take it
    while (!bvalid) begin
      if (held_store_count(kind) != store_start) fail($sformatf("%s stored early", label));
      @(posedge clk);
      @(negedge clk);
      if (++waited > TIMEOUT) begin
        fail($sformatf("%s never answered", label));
        break;
      end
    end
    if (kind == HELD_EPOCH && epoch == epoch_start)
      fail("epoch-held write answered before the epoch changed");
    if (kind == HELD_MODE && done_count == done_start)
      fail("held write answered before the mode change took effect");
    if (kind == HELD_ENGINE && delay_hold)
      fail("engine-held write answered while the engine holds");
    $display("%s answered after %0d clocks", label, waited);
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    repeat (2) @(posedge clk);
    if (held_store_count(kind) != store_start + 1) fail($sformatf("%s not stored once", label));
  endtask

  // Candidate event pulsed in the clock in which an IRQ_STATUS clear is
  // applied, or in the clock before it as a control
  task automatic inst_event_clear(input int inst, input bit same_clock);
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] value;
    logic [AXIL_DATA_W-1:0] expect_value;
    logic [AXIL_DATA_W-1:0] others;
    addr = INST_BASE + INST_STRIDE * AXIL_ADDR_W'(inst) + AXIL_ADDR_W'(INST_IRQ_STATUS);
    axi_write(addr, 32'h1 << IRQ_CAND);
    axi_read(addr, others);
    others &= 32'h3F & ~(32'h1 << IRQ_CAND);

    // Present address and data together, so the write is applied one clock after its handshake
    @(negedge clk);
    awvalid = 1'b1;
    wvalid = 1'b1;
    awaddr = addr;
    wdata = 32'h1 << IRQ_CAND;
    bready = 1'b1;
    cand_event[inst] = !same_clock;
    #1;
    if (!(awready && wready)) fail("status clear not taken at once");
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    cand_event[inst] = same_clock;
    #1;
    if (bvalid) fail("status clear answered before it was applied");
    @(posedge clk);
    @(negedge clk);
    cand_event[inst] = 1'b0;
    #1;
    if (!bvalid) fail("status clear not applied in the clock after its handshake");
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;

    // Check that only the event in the clock of the clear survives
    expect_value = others | (same_clock ? (32'h1 << IRQ_CAND) : 32'h0);
    axi_read(addr, value);
    if ((value & 32'h3F) != expect_value) begin
      fail($sformatf(
           "instance %0d IRQ_STATUS %02h after an event %0s its clear, expected %02h",
           inst,
           value,
           same_clock ? "in the clock of" : "one clock before",
           expect_value
           ));
    end
  endtask

  // Random events against reference sums
  task automatic events(int cycles);
    logic [AXIL_DATA_W-1:0] value;
    longint unsigned base[12];
    longint unsigned sums[7];
    logic [NUM_SAT_STAGES-1:0] stages = '0;
    logic [GLOBAL_IRQ_W-1:0] irq = '0;
    logic [ADC_COUNT_W-1:0] last_exp = '0;
    logic [ADC_COUNT_W-1:0] last_seen = '0;
    int narrow = 0;
    logic [AXIL_ADDR_W-1:0] counter_addr[7] = '{
        REG_GAP_COUNT,
        REG_ONEPOL_COUNT,
        REG_PFB_SAT_COUNT,
        REG_REQ_SAT_COUNT,
        REG_FRAME_DROP_COUNT,
        REG_FRAME_COUNT,
        REG_RING_DROP_COUNT
    };

    axi_read(REG_GAP_EXP_LO, value);
    last_exp[31:0] = value;
    axi_read(REG_GAP_EXP_HI, value);
    last_exp[63:32] = value;
    axi_read(REG_GAP_SEEN_LO, value);
    last_seen[31:0] = value;
    axi_read(REG_GAP_SEEN_HI, value);
    last_seen[63:32] = value;
    for (int k = 0; k < 7; k++) begin
      axi_read(counter_addr[k], value);
      base[k] = value;
      sums[k] = 0;
    end
    if (narrow_sat != narrow_wrap) fail("narrow counters differ before events");
    narrow = narrow_sat;

    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      gap_event = rng.chance(10);
      gap_exp = {rng.next()};
      gap_seen = {rng.next()};
      onepol_event = rng.chance(5);
      pfb_sat_count = rng.chance(40) ? SAT_EVENT_W'(rng.range(0, 15)) : '0;
      frame_event = rng.chance(50);
      fft_sat_stage = rng.chance(3) ? NUM_SAT_STAGES'(1 << rng.range(0, NUM_SAT_STAGES - 1)) : '0;
      req_sat_count = rng.chance(20) ? SAT_EVENT_W'(rng.range(0, 15)) : '0;
      frame_drop_event = rng.chance(2);
      ring_drop_event = rng.chance(2);
      ring_fault = rng.chance(1);
      sums[0] += gap_event;
      sums[1] += onepol_event;
      sums[2] += pfb_sat_count;
      sums[3] += req_sat_count;
      sums[4] += frame_drop_event;
      sums[5] += frame_event;
      sums[6] += ring_drop_event;
      narrow += pfb_sat_count;
      stages |= fft_sat_stage;
      if (gap_event) begin
        last_exp  = gap_exp;
        last_seen = gap_seen;
      end
      irq |= {
        ring_drop_event,
        2'b00,
        ring_fault,
        frame_drop_event,
        |fft_sat_stage,
        onepol_event,
        gap_event
      };
      @(posedge clk);
    end
    @(negedge clk);
    {gap_event, onepol_event, frame_event, frame_drop_event, ring_drop_event, ring_fault} = '0;
    pfb_sat_count = '0;
    req_sat_count = '0;
    fft_sat_stage = '0;
    @(posedge clk);

    // Compare counters, logs and sticky bits
    for (int k = 0; k < 7; k++) begin
      logic [AXIL_DATA_W-1:0] expect_count;
      longint unsigned total = base[k] + sums[k];
      expect_count = (k == 5) ? AXIL_DATA_W'(total) : ((total > 32'hFFFF_FFFF) ? '1 :
                                                        AXIL_DATA_W'(total));
      axi_read(counter_addr[k], value);
      if (value != expect_count)
        fail($sformatf("counter %03h: %0d, expected %0d", counter_addr[k], value, expect_count));
    end
    $display("counted %0d gaps, %0d filter saturations, %0d frames", sums[0], sums[2], sums[5]);
    if (narrow_sat != ((narrow > 255) ? 8'hFF : 8'(narrow))) fail("narrow saturating counter");
    if (narrow_wrap != 8'(narrow)) fail("narrow wrapping counter");
    axi_read(REG_GAP_EXP_LO, value);
    if (value != last_exp[31:0]) fail("GAP_EXP_LO");
    axi_read(REG_GAP_EXP_HI, value);
    if (value != last_exp[63:32]) fail("GAP_EXP_HI");
    axi_read(REG_GAP_SEEN_LO, value);
    if (value != last_seen[31:0]) fail("GAP_SEEN_LO");
    axi_read(REG_GAP_SEEN_HI, value);
    if (value != last_seen[63:32]) fail("GAP_SEEN_HI");
    axi_read(REG_FFT_SAT_FLAGS, value);
    if (value != AXIL_DATA_W'(stages))
      fail($sformatf("FFT_SAT_FLAGS %0h, expected %0h", value, stages));
    axi_read(REG_IRQ_STATUS, value);
    if (value != AXIL_DATA_W'(irq)) fail($sformatf("IRQ_STATUS %0h, expected %0h", value, irq));

    // Clear part of the sticky bits, then the rest
    axi_write(REG_FFT_SAT_FLAGS, 32'h0000_0155);
    axi_read(REG_FFT_SAT_FLAGS, value);
    if (value != AXIL_DATA_W'(stages & ~13'h0155)) fail("FFT_SAT_FLAGS after a partial clear");
    axi_write(REG_IRQ_ENABLE, AXIL_DATA_W'(irq));
    repeat (2) @(posedge clk);
    if (irq_global !== (irq != 0)) fail("global interrupt level");
    axi_write(REG_IRQ_STATUS, 32'h0000_0005);
    axi_read(REG_IRQ_STATUS, value);
    if (value != AXIL_DATA_W'(irq & ~8'h05)) fail("IRQ_STATUS after a partial clear");

    // An event pulse meeting the clear of its bit leaves the bit set
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = REG_IRQ_STATUS;
    wdata   = 32'h0000_00FF;
    bready  = 1'b1;
    #1;
    if (!(awready && wready)) fail("status clear not taken at once");
    gap_event = 1'b1;
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    @(posedge clk);
    @(negedge clk);
    gap_event = 1'b0;
    #1;
    while (!bvalid) begin
      @(posedge clk);
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    axi_read(REG_IRQ_STATUS, value);
    if (value != (32'h1 << IRQ_GAP)) fail($sformatf("gap bit lost to a clear: %0h", value));

    // A level event wins over a clear in the same clock
    @(negedge clk);
    ring_fault = 1'b1;
    axi_write(REG_IRQ_STATUS, 32'h0000_00FF);
    axi_read(REG_IRQ_STATUS, value);
    if (value != (32'h1 << IRQ_RING_FAULT)) fail($sformatf("ring fault bit lost: %0h", value));
    axi_read(REG_RING_STATUS, value);
    if (value != ((32'h2A5 << 16) | 32'h4)) fail($sformatf("RING_STATUS %0h", value));
    @(negedge clk);
    ring_fault = 1'b0;
    axi_write(REG_IRQ_STATUS, 32'h0000_00FF);
    axi_write(REG_FFT_SAT_FLAGS, 32'hFFFF_FFFF);
    axi_write(REG_IRQ_ENABLE, 0);
    axi_read(REG_IRQ_STATUS, value);
    if (value != 0) fail("IRQ_STATUS not cleared");
    axi_read(REG_FFT_SAT_FLAGS, value);
    if (value != 0) fail("FFT_SAT_FLAGS not cleared");
    if (irq_global) fail("global interrupt still high");
  endtask

  // Reset with a write and a read outstanding, then access in the first clock after it
  task automatic reset_traffic();
    logic [AXIL_DATA_W-1:0] value;
    bit fire;
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = REG_SCRATCH;
    wdata   = 32'hDEAD_BEEF;
    arvalid = 1'b1;
    araddr  = REG_ID;
    bready  = 1'b0;
    rready  = 1'b0;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    repeat (3) begin
      @(negedge clk);
      #1;
      check_quiet("in reset");
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;
    ring_running = 1'b0;
    for (int k = 0; k < NUM_INST; k++) begin
      inst_pinned[k] = '0;
      token_level[k] = '0;
    end
    span_busy = '0;
    mode_delay = 20;
    awaddr = REG_SCRATCH;
    wdata = 32'h5A5A_0001;
    araddr = REG_SCRATCH;
    #1;
    check_quiet("first clock after reset");
    @(posedge clk);
    @(negedge clk);
    #1;
    if (!(awready && wready && arready)) fail("no ready in the second clock after reset");
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b1;
    bready  = 1'b1;
    #1;
    if (!rvalid || (rdata != 0)) fail($sformatf("read after reset: %b %0h", rvalid, rdata));
    fire = bvalid;
    @(posedge clk);
    if (!fire) begin
      @(negedge clk);
      #1;
      if (!bvalid) fail("write after reset not answered");
      @(posedge clk);
    end
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    axi_read(REG_SCRATCH, value);
    if (value != 32'h5A5A_0001) fail($sformatf("write after reset: %0h", value));
    axi_write(REG_SCRATCH, 0);
  endtask

  // Queue a candidate and pulse its event
  task automatic push_candidate(int inst, cor_cand_t cand);
    @(negedge clk);
    cand_q[inst].push_back(cand);
    cand_ready_q[inst].push_back(cycle + longint'(rng.range(0, 3)));
    cand_event[inst] = 1'b1;
    @(negedge clk);
    cand_event = '0;
  endtask

  // Pop, then issue a read in the clock after the write response
  task automatic pop_then_read(int inst, logic [AXIL_DATA_W-1:0] expect_head,
                               logic [AXIL_DATA_W-1:0] expect_level);
    logic [AXIL_ADDR_W-1:0] base;
    logic [AXIL_DATA_W-1:0] value;
    bit aw_done = 0;
    bit w_done = 0;
    bit b_fire = 0;
    bit ar_fire = 0;
    int held = 0;
    int waited = 0;
    base = INST_BASE + INST_STRIDE * AXIL_ADDR_W'(inst);
    @(negedge clk);
    #1;
    if (bvalid) fail("write response pending before a pop");
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      awvalid = !aw_done;
      wvalid  = !w_done;
      awaddr  = base + AXIL_ADDR_W'(INST_CAND_POP);
      wdata   = 32'h1;
      bready  = 1'b1;
      #1;
      aw_done |= awvalid && awready;
      w_done |= wvalid && wready;
      b_fire = bvalid;
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail("pop write not accepted");
        return;
      end
    end
    while (!b_fire) begin
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      #1;
      b_fire = bvalid;
      @(posedge clk);
      if (++waited > TIMEOUT) begin
        fail("pop write got no response");
        return;
      end
    end
    do begin
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      bready  = 1'b0;
      arvalid = 1'b1;
      araddr  = base + AXIL_ADDR_W'(INST_CAND_HEAD0);
      rready  = 1'b1;
      #1;
      ar_fire = arready;
      if (!ar_fire) held++;
      @(posedge clk);
    end while (!ar_fire && (held < TIMEOUT));
    @(negedge clk);
    arvalid = 1'b0;
    #1;
    if (!rvalid) fail("read after a pop got no data in one clock");
    value = rdata;
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
    if (held > 2) fail($sformatf("read after a pop held %0d clocks", held));
    if (value != expect_head) begin
      fail($sformatf(
           "instance %0d CAND_HEAD0 after a pop: %08h, expected %08h", inst, value, expect_head));
    end
    axi_read(base + AXIL_ADDR_W'(INST_CAND_LEVEL), value);
    if (value != expect_level) begin
      fail($sformatf(
           "instance %0d CAND_LEVEL after a pop: %0d, expected %0d", inst, value, expect_level));
    end
  endtask

  // Pop writes with every valid held high
  task automatic pop_burst(int inst, int count);
    int sent = 0;
    int answered = 0;
    int waited = 0;
    while ((sent < count) || (answered < count)) begin
      bit fire;
      @(negedge clk);
      awvalid = (sent < count);
      wvalid  = (sent < count);
      awaddr  = INST_BASE + INST_STRIDE * AXIL_ADDR_W'(inst) + AXIL_ADDR_W'(INST_CAND_POP);
      wdata   = 32'h1;
      bready  = 1'b1;
      #1;
      fire = awvalid && awready && wready;
      if (bvalid) answered++;
      @(posedge clk);
      if (fire) sent++;
      if (++waited > TIMEOUT) begin
        fail("pop burst did not finish");
        break;
      end
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    $display("%0d pops of instance %0d answered in %0d clocks", count, inst, waited);
  endtask

  // Random search events against reference sums
  task automatic search_events(int cycles);
    logic [AXIL_DATA_W-1:0] value;
    longint unsigned base[NUM_INST][7];
    longint unsigned sums[NUM_INST][7];
    logic [NUM_INST-1:0] cand_seen = '0;
    logic [NUM_INST-1:0] drop_seen = '0;
    logic [NUM_INST-1:0] dump_done_seen = '0;
    cor_trig_refuse_e last_reason[NUM_INST];
    logic [7:0] counter_offset[7] = '{
        INST_EXCISED_COUNT,
        INST_QUOTA_DROP_COUNT,
        INST_QUEUE_DROP_COUNT,
        INST_TRIG_REFUSED_COUNT,
        INST_BLOCK_COUNT,
        INST_DUMP_COUNT,
        INST_SK_FLAG_COUNT
    };
    logic [AXIL_ADDR_W-1:0] group;

    for (int k = 0; k < NUM_INST; k++) begin
      group = INST_BASE + INST_STRIDE * AXIL_ADDR_W'(k);
      for (int n = 0; n < 7; n++) begin
        axi_read(group + AXIL_ADDR_W'(counter_offset[n]), value);
        base[k][n] = value;
        sums[k][n] = 0;
      end
      axi_read(group + AXIL_ADDR_W'(INST_TRIG_STATUS), value);
      last_reason[k] = cor_trig_refuse_e'(value[TRIG_STATUS_REASON_LSB+:TRIG_STATUS_REASON_W]);
    end

    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int k = 0; k < NUM_INST; k++) begin
        excise_event[k] = rng.chance(20);
        quota_drop_event[k] = rng.chance(10);
        queue_drop_event[k] = rng.chance(5);
        trig_refused_event[k] = rng.chance(8);
        block_done[k] = rng.chance(15);
        cand_event[k] = rng.chance(3);
        dump_event[k] = rng.chance(12);
        dump_done_event[k] = rng.chance(1);
        sk_flag_event[k] = rng.chance(25);
        trig_refuse_reason[k] = cor_trig_refuse_e'(3'(rng.next()));
        if (trig_refused_event[k]) last_reason[k] = trig_refuse_reason[k];
        sums[k][0] += excise_event[k];
        sums[k][1] += quota_drop_event[k];
        sums[k][2] += queue_drop_event[k];
        sums[k][3] += trig_refused_event[k];
        sums[k][4] += block_done[k];
        sums[k][5] += dump_event[k];
        sums[k][6] += sk_flag_event[k];
      end
      cand_seen |= cand_event;
      dump_done_seen |= dump_done_event;
      drop_seen |= queue_drop_event;
      @(posedge clk);
    end
    @(negedge clk);
    excise_event = '0;
    quota_drop_event = '0;
    queue_drop_event = '0;
    trig_refused_event = '0;
    block_done = '0;
    cand_event = '0;
    dump_event = '0;
    dump_done_event = '0;
    sk_flag_event = '0;
    for (int k = 0; k < NUM_INST; k++) trig_refuse_reason[k] = cor_trig_refuse_e'(3'(rng.next()));
    @(posedge clk);

    for (int k = 0; k < NUM_INST; k++) begin
      group = INST_BASE + INST_STRIDE * AXIL_ADDR_W'(k);
      for (int n = 0; n < 7; n++) begin
        axi_read(group + AXIL_ADDR_W'(counter_offset[n]), value);
        if (value != AXIL_DATA_W'(base[k][n] + sums[k][n])) begin
          fail($sformatf(
               "instance %0d counter %02h: %0d, expected %0d",
               k,
               counter_offset[n],
               value,
               base[k][n] + sums[k][n]
               ));
        end
      end
      axi_read(group + AXIL_ADDR_W'(INST_IRQ_STATUS), value);
      if ((value[IRQ_CAND] != cand_seen[k]) || (value[IRQ_QUEUE_DROP] != drop_seen[k]) ||
          (value[IRQ_DUMP_DONE] != dump_done_seen[k])) begin
        fail($sformatf("instance %0d IRQ_STATUS %02h after search events", k, value));
      end
      axi_read(group + AXIL_ADDR_W'(INST_TRIG_STATUS), value);
      if (value[TRIG_STATUS_REASON_LSB+:TRIG_STATUS_REASON_W] != last_reason[k]) begin
        fail($sformatf(
             "instance %0d TRIG_STATUS %08h, expected reason %0d", k, value, last_reason[k]));
      end
      $display("instance %0d: %0d excised, %0d blocks, %0d dumps, %0d flags", k, sums[k][0],
               sums[k][4], sums[k][5], sums[k][6]);
    end

    // Clear the three event bits again
    for (int k = 0; k < NUM_INST; k++) begin
      group = INST_BASE + INST_STRIDE * AXIL_ADDR_W'(k);
      axi_write(group + AXIL_ADDR_W'(INST_IRQ_STATUS),
                (32'h1 << IRQ_CAND) | (32'h1 << IRQ_QUEUE_DROP) | (32'h1 << IRQ_DUMP_DONE));
    end

    // Meet a clear with an event in its clock, and one clock before it
    for (int k = 0; k < NUM_INST; k++) begin
      inst_event_clear(k, 1'b1);
      inst_event_clear(k, 1'b0);
    end
    $display("instance event and status clear in one clock checked");
  endtask

  // Run the command script
  initial begin
    string outdir;
    int fd;
    int count;
    logic [63:0] op;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [AXIL_DATA_W-1:0] value;
    int commands;

    commands = 0;
    rng = new(plusarg_seed(32'h7265_6773));
    outdir = plusarg_outdir();
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    for (int k = 0; k < NUM_INST; k++) begin
      inst_pinned[k] = '0;
      inst_fault_cause[k] = FAULT_NONE;
      plan_rule[k] = PLAN_OK;
      plan_entry[k] = '0;
      tree_sat_count[k] = '0;
      start_frame[k] = '0;
      ring_samples[k] = '0;
      trig_refuse_reason[k] = TRIG_OK;
      token_level[k] = '0;
    end

    // Valids raised in reset must not be taken until the second clock after it
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = REG_SCRATCH;
    wdata   = 32'h0BAD_CAFE;
    arvalid = 1'b1;
    araddr  = REG_SCRATCH;
    @(posedge clk);
    repeat (4) begin
      @(negedge clk);
      #1;
      check_quiet("in reset");
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_quiet("first clock after reset");
    @(posedge clk);
    @(negedge clk);
    #1;
    if (!(awready && wready && arready)) fail("no ready in the second clock after reset");
    @(posedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b1;
    #1;
    if (!rvalid || (rdata != 0)) fail("first read after reset");
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b1;
    #1;
    if (!bvalid) fail("first write after reset not answered");
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    axi_write(REG_SCRATCH, 0);
    $display("reset checks done");

    fd = $fopen({outdir, "/commands.txt"}, "r");
    if (fd == 0) begin
      fail("cannot open commands.txt");
      $display("TEST FAILED");
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s %h %h %h\n", op, a, b, c);
      if (count <= 0) break;
      if (count != 4) begin
        fail($sformatf("bad command line after %0d commands", commands));
        break;
      end
      commands++;
      unique case (op)
        "W": axi_write(a[AXIL_ADDR_W-1:0], b[AXIL_DATA_W-1:0]);
        "R": begin
          axi_read(a[AXIL_ADDR_W-1:0], value);
          if ((value & c[31:0]) != b[31:0]) begin
            fail($sformatf(
                 "command %0d: read %04h = %08h, expected %08h under %08h",
                 commands,
                 a[15:0],
                 value,
                 b[31:0],
                 c[31:0]
                 ));
          end
        end
        "P": begin
          int polls;
          polls = 0;
          do begin
            axi_read(a[AXIL_ADDR_W-1:0], value);
            polls++;
          end while (((value & c[31:0]) != b[31:0]) && (polls < 500));
          if (polls >= 500) begin
            fail($sformatf("command %0d: poll %04h timed out at %08h", commands, a[15:0], value));
          end
        end
        "S": begin
          @(negedge clk);
          unique case (a)
            1: begin
              inst_fault[b[1:0]] = 1'b1;
              inst_fault_cause[b[1:0]] = cor_fault_e'(b[6:4]);
              @(negedge clk);
              inst_fault = '0;
            end
            2: inst_pinned[b[1:0]] = b[8+:SEG_CNT_W];
            3: mode_delay = int'(b);
            4: ring_running = b[0];
            5: start_frame[b[1:0]] = b[63:32];
            6: begin
              epoch_bump = 1'b1;
              @(negedge clk);
              epoch_bump = 1'b0;
            end
            7: begin
              trig_refused_event[b[1:0]] = 1'b1;
              trig_refuse_reason[b[1:0]] = cor_trig_refuse_e'(b[6:4]);
              @(negedge clk);
              trig_refused_event = '0;
              trig_refuse_reason[b[1:0]] = cor_trig_refuse_e'(~b[6:4]);
            end
            8: span_busy[b[1:0]] = b[4];
            9: token_level[b[1:0]] = b[8+:SEG_CNT_W];
            11: ring_samples[b[1:0]] = b[63:32];
            12: epoch_lag = int'(b);
            13: engine_lag = int'(b);
            10: begin
              dump_done_event[b[1:0]] = 1'b1;
              @(negedge clk);
              dump_done_event = '0;
            end
            14: begin
              plan_fault[b[1:0]] = 1'b1;
              plan_rule[b[1:0]]  = cor_plan_rule_e'(b[6:4]);
              plan_entry[b[1:0]] = b[32+:ENTRY_IDX_W];
              if (b[10:8] != 3'd0) begin
                inst_fault[b[1:0]] = 1'b1;
                inst_fault_cause[b[1:0]] = cor_fault_e'(b[10:8]);
              end
              @(negedge clk);
              plan_fault = '0;
              inst_fault = '0;
              plan_rule[b[1:0]] = PLAN_OK;
              plan_entry[b[1:0]] = ~b[32+:ENTRY_IDX_W];
            end
            15: begin
              for (int n = 0; n < int'(b[63:32]); n++) begin
                tree_sat_count[b[1:0]] = b[8+:SAT_INC_W];
                @(negedge clk);
              end
              tree_sat_count[b[1:0]] = '0;
            end
            default: fail($sformatf("unknown input %0d", a));
          endcase
        end
        "X": begin
          @(negedge clk);
          if (observe(int'(a), int'(b)) != c) begin
            fail($sformatf(
                 "command %0d: port %0d[%0d] = %0h, expected %0h",
                 commands,
                 a,
                 b,
                 observe(
                     int'(a), int'(b)
                 ),
                 c
                 ));
          end
        end
        "H": held_write(a[AXIL_ADDR_W-1:0], b[AXIL_DATA_W-1:0], HELD_MODE);
        "G": held_write(a[AXIL_ADDR_W-1:0], b[AXIL_DATA_W-1:0], HELD_EPOCH);
        "D": begin
          int waited;
          int gains;
          waited = 0;
          while (!delay_hold && waited < TIMEOUT) begin
            @(posedge clk);
            waited++;
          end
          gains = gain_count;
          axi_write(REG_GAIN_DATA, c[AXIL_DATA_W-1:0]);
          repeat (2) @(posedge clk);
          if (gain_count != gains + 1 || !delay_hold)
            fail("gain write held by the engine's delay hold");
          held_write(a[AXIL_ADDR_W-1:0], b[AXIL_DATA_W-1:0], HELD_ENGINE);
        end
        "Q": push_candidate(int'(a), cor_cand_t'({b, c}));
        "U": pop_then_read(int'(a), b[AXIL_DATA_W-1:0], c[AXIL_DATA_W-1:0]);
        "V": pop_burst(int'(a), int'(b));
        "F": search_events(int'(a));
        "E": events(int'(a));
        "B": back_to_back(int'(a));
        "Z": reset_traffic();
        "C": repeat (int'(a)) @(posedge clk);
        "M": $display("step %0d at cycle %0d, %0d errors", a, cycle, errors);
        default: fail($sformatf("unknown command %s", op));
      endcase
    end
    $fclose(fd);
    repeat (10) @(posedge clk);
    $display("%0d commands run", commands);
    if (commands < 100) fail("too few commands");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
