// Block descriptor of one instance

module cor_dedisp_sched_desc
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Active configuration and channel mode
    input cor_inst_cfg_t i_cfg,
    input cor_mode_e i_mode,

    // Prepare again, or drop the descriptor after the block's last grant or a restart
    input logic i_reload,
    input logic i_clear,

    // Descriptor
    output logic o_idle,
    output logic o_valid,
    output logic o_moved,
    output logic o_done,
    output cor_inst_cfg_t o_cfg,
    output logic [DMSTEP_W-1:0] o_step,
    output logic [CHAN_CNT_W-1:0] o_chans,
    output logic [AXI_ADDR_W-1:0] o_plan_addr,
    output logic [AXI_ADDR_W-1:0] o_state_addr,
    output logic [ENGINE_DELAY_W-1:0] o_dmax,
    output logic [5:0] o_jobs,
    output logic [TRIAL_W-1:0] o_quot,
    output logic [5:0] o_big_jobs,
    output logic [COST_W-1:0] o_cost_big,
    output logic [COST_W-1:0] o_cost_small,
    output logic [BDM_W-1:0] o_step_big,
    output logic [BDM_W-1:0] o_step_small,
    output logic o_fetch_bound
);

  localparam int J_W = 6;
  localparam int SPAN_W = DM_CNT_W + DMSTEP_W;
  localparam int TILES_W = 10;
  localparam int WORK_W = 14;
  localparam int DIV_STEPS = TRIAL_W;
  localparam int EXTRA_W = 12;
  // Compute clocks of the shortest channel block, 16 channels of one trial
  localparam int SHORTEST_BLOCK = 64;

  typedef enum logic [3:0] {
    PREP_IDLE,
    PREP_LOAD,
    PREP_SPAN,
    PREP_SIZE,
    PREP_DIVIDE,
    PREP_WORK,
    PREP_COST,
    PREP_SCALE,
    PREP_EXTRA
  } prep_e;

  prep_e prep_r;
  logic desc_valid_r;
  cor_inst_cfg_t cfg_r;
  logic [NDM_W-1:0] ndm_r;
  logic [DM0_W-1:0] dm0_r;
  logic [DMSTEP_W-1:0] step_r;
  logic [CHAN_CNT_W-1:0] chans_r;
  logic [AXI_ADDR_W-1:0] plan_addr_r;
  logic [AXI_ADDR_W-1:0] state_addr_r;
  logic [BDM_W-1:0] span_r;
  logic [BDM_W-1:0] bmax_r;
  logic [ENGINE_DELAY_W-1:0] dmax_r;
  logic [TILES_W-1:0] tiles_r;
  logic [J_W-1:0] jobs_r;
  logic [TRIAL_W-1:0] quot_r;
  logic [NDM_W-1:0] quot_acc_r;
  logic [2:0] div_bit_r;
  logic [J_W-1:0] big_jobs_r;
  logic [WORK_W-1:0] work_big_r;
  logic [WORK_W-1:0] work_small_r;
  logic [COST_W-1:0] cost_big_r;
  logic [COST_W-1:0] cost_small_r;
  logic [WORK_W-1:0] shorter_big_r;
  logic [WORK_W-1:0] shorter_small_r;
  logic [EXTRA_W-1:0] extra_big_r;
  logic [EXTRA_W-1:0] extra_small_r;
  logic [COST_W-1:0] scaled_big_r;
  logic [COST_W-1:0] scaled_small_r;
  logic [BDM_W-1:0] step_big_r;
  logic [BDM_W-1:0] step_small_r;

  logic [NDM_W:0] div_try;
  logic [WORK_W-1:0] work_big;
  logic [WORK_W-1:0] work_small;
  logic [WORK_W-1:0] work_fetch;
  logic [WORK_W-1:0] overlap_big;
  logic [WORK_W-1:0] overlap_small;

  // Extra charge of a job in half clocks, E x M/256 engine clocks, which keeps
  // the admitted load independent of M
  function automatic logic [COST_W-1:0] extra_half_clocks(logic [EXTRA_W-1:0] extra,
                                                          cor_mode_e mode);
    logic [COST_W-1:0] scaled;
    scaled = COST_W'(extra) << (mode_log2(mode) - 4'd7);
    return mode_radix3(mode) ? scaled + (scaled << 1) : scaled;
  endfunction

  assign div_try = (NDM_W + 1)'(quot_acc_r) + ((NDM_W + 1)'(jobs_r) << div_bit_r);
  assign work_fetch = WORK_W'(tiles_r) * WORK_W'(9);
  assign work_big = (WORK_W'(quot_r + 1'b1) << 7) > work_fetch ? (WORK_W'(quot_r + 1'b1) << 7) : work_fetch;
  assign work_small = (WORK_W'(quot_r) << 7) > work_fetch ? (WORK_W'(quot_r) << 7) : work_fetch;
  // The first window of a job loads while the job before computes its last
  // channel block, which can take as little as 64 clocks
  assign overlap_big = (WORK_W'(quot_r + 1'b1) << 7) < work_fetch ? (WORK_W'(quot_r + 1'b1) << 7) : work_fetch;
  assign overlap_small = (WORK_W'(quot_r) << 7) < work_fetch ? (WORK_W'(quot_r) << 7) : work_fetch;

  // Any field counts, because the block start hands the whole copy on
  assign o_moved = (cfg_r != i_cfg) || (chans_r != inst_chans(i_mode, i_cfg.nf));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_r <= PREP_IDLE;
      desc_valid_r <= 1'b0;
    end else begin
      unique case (prep_r)
        PREP_IDLE: begin
          if (i_reload) begin
            desc_valid_r <= 1'b0;
            prep_r <= PREP_LOAD;
          end
        end
        PREP_LOAD: begin
          cfg_r   <= i_cfg;
          ndm_r   <= i_cfg.ndm;
          dm0_r   <= i_cfg.dm0;
          step_r  <= i_cfg.dm_step;
          chans_r <= inst_chans(i_mode, i_cfg.nf);
          prep_r  <= PREP_SPAN;
        end
        PREP_SPAN: begin
          span_r <= BDM_W'(SPAN_W'(ndm_r - 1'b1) * SPAN_W'(step_r));
          jobs_r <= J_W'((32'(ndm_r) + NUM_LANES - 1) >> 6);
          plan_addr_r <= cfg_r.window.base + AXI_ADDR_W'({cfg_r.tree.plan_offset, PLAN_OFFSET_LSB'(0)});
          state_addr_r <= cfg_r.window.base + AXI_ADDR_W'({cfg_r.tree.state_offset, STATE_OFFSET_LSB'(0)});
          prep_r <= PREP_SIZE;
        end
        PREP_SIZE: begin
          bmax_r <= BDM_W'(dm0_r) + BDM_W'(span_r);
          quot_acc_r <= '0;
          quot_r <= '0;
          div_bit_r <= 3'(DIV_STEPS - 1);
          prep_r <= PREP_DIVIDE;
        end
        PREP_DIVIDE: begin
          // Trials per job by restoring division, one quotient bit a clock
          if (div_try <= (NDM_W + 1)'(ndm_r)) begin
            quot_acc_r <= NDM_W'(div_try);
            quot_r[div_bit_r] <= 1'b1;
          end
          div_bit_r <= div_bit_r - 1'b1;
          dmax_r <= ENGINE_DELAY_W'((32'(bmax_r) + 255) >> DELAY_FRAC_BITS);
          tiles_r <= TILES_W'(((32'(dmax_r) + BLOCK_SAMPLES + TILE_SAMPLES - 1) >> 4) + 1);
          if (div_bit_r == '0) begin
            prep_r <= PREP_WORK;
          end
        end
        PREP_WORK: begin
          work_big_r <= work_big;
          work_small_r <= work_small;
          shorter_big_r <= overlap_big;
          shorter_small_r <= overlap_small;
          prep_r <= PREP_COST;
        end
        PREP_COST: begin
          big_jobs_r <= J_W'(ndm_r - quot_acc_r);
          cost_big_r <= COST_W'(chans_r >> 4) * COST_W'(work_big_r);
          cost_small_r <= COST_W'(chans_r >> 4) * COST_W'(work_small_r);
          step_big_r <= BDM_W'(quot_r + 1'b1) * BDM_W'(step_r);
          step_small_r <= BDM_W'(quot_r) * BDM_W'(step_r);
          extra_big_r <= (shorter_big_r > WORK_W'(SHORTEST_BLOCK)) ?
              EXTRA_W'(shorter_big_r - WORK_W'(SHORTEST_BLOCK)) : '0;
          extra_small_r <= (shorter_small_r > WORK_W'(SHORTEST_BLOCK)) ?
              EXTRA_W'(shorter_small_r - WORK_W'(SHORTEST_BLOCK)) : '0;
          prep_r <= PREP_SCALE;
        end
        PREP_SCALE: begin
          scaled_big_r <= extra_half_clocks(extra_big_r, i_mode);
          scaled_small_r <= extra_half_clocks(extra_small_r, i_mode);
          prep_r <= PREP_EXTRA;
        end
        PREP_EXTRA: begin
          cost_big_r <= cost_big_r + scaled_big_r;
          cost_small_r <= cost_small_r + scaled_small_r;
          desc_valid_r <= 1'b1;
          prep_r <= PREP_IDLE;
        end
        default: prep_r <= PREP_IDLE;
      endcase

      // Take the next block after its last job, or start again
      if (i_clear) begin
        desc_valid_r <= 1'b0;
        prep_r <= PREP_IDLE;
      end
    end
  end

  assign o_idle = (prep_r == PREP_IDLE);
  assign o_valid = desc_valid_r;
  assign o_done = (prep_r == PREP_EXTRA) && !i_clear;
  assign o_cfg = cfg_r;
  assign o_step = step_r;
  assign o_chans = chans_r;
  assign o_plan_addr = plan_addr_r;
  assign o_state_addr = state_addr_r;
  assign o_dmax = dmax_r;
  assign o_jobs = jobs_r;
  assign o_quot = quot_r;
  assign o_big_jobs = big_jobs_r;
  assign o_cost_big = cost_big_r;
  assign o_cost_small = cost_small_r;
  assign o_step_big = step_big_r;
  assign o_step_small = step_small_r;

  // A job of the larger size fetches longer than it computes
  assign o_fetch_bound = (WORK_W'(quot_r + 1'b1) << 7) < work_fetch;

`ifndef SYNTHESIS
  // A descriptor is valid only at rest
  a_valid_idle :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> o_idle);
`endif

endmodule
