// Boxcar drain sequencer

module cor_boxcar_seq
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
#(
    parameter int WB_DEPTH   = 16,
    parameter int WB_LEVEL_W = $clog2(WB_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic i_drain_valid,
    output logic o_drain_ready,
    // Job boundaries do not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_drain_beat_t i_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the DM grid, threshold, shift and warm-up are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [NUM_INST-1:0] i_block_start,

    // Loaded record
    input logic i_loaded,
    input logic [INST_W-1:0] i_loaded_inst,
    input logic [DM_W-1:0] i_loaded_dm,
    input cor_box_stats_t i_loaded_stats,
    output logic o_use,
    output logic o_cancel,
    output logic o_demand_valid,
    input logic i_table_full,

    // Room for the results of the DMs in flight
    input logic [WB_LEVEL_W-1:0] i_wb_level,
    input logic i_wb_record_done,
    input logic [EVENT_LEVEL_W-1:0] i_event_level,
    input logic i_dm_out,

    // Stream ends after restarts
    input logic [NUM_INST-1:0] i_inst_busy,
    output logic o_end_valid,
    output logic [INST_W-1:0] o_end_inst,
    input logic i_end_taken,

    // Beat into the pipeline, with the statistics of the two newest DMs
    output logic o_in_valid,
    output cor_box_tag_t o_in_tag,
    output logic signed [ACC_W-1:0] o_in_x[DRAIN_LANES],
    output logic signed [MEAN_W-1:0] o_in_mean,
    output logic signed [MEAN_W-1:0] o_pair_mean[2],
    output logic [VAR_W-1:0] o_pair_var[2]
);

  localparam int EVENTS_PER_DM = ROWS_PER_BLOCK + 2;
  // Events of the one DM whose last row has left the row maxima and whose
  // markers are not yet buffered
  localparam int EVENTS_AFTER_ROWS = 3;
  localparam int FLIGHT_W = 3;
  localparam int ROOM_W = 8;

  typedef enum logic {
    PHASE_IDLE,
    PHASE_DATA
  } cor_box_phase_e;

  // Block settings
  cor_box_block_cfg_t block_cfg_r[NUM_INST];
  cor_box_block_cfg_t slot_cfg_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOT_W-1:0] started_r[NUM_INST];
  cor_box_block_cfg_t current_cfg;
  // The DM tag reads only the threshold, shift and warm-up of the settings
  /* verilator lint_off UNUSEDSIGNAL */
  cor_box_block_cfg_t head_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TIME_W-1:0] block_r[NUM_INST];
  logic [NUM_INST-1:0] block_seen_r;
  logic [NUM_INST-1:0] fresh_r;
  logic [WARM_W-1:0] warm_r[NUM_INST];
  logic [WARM_W-1:0] warm_now;
  logic [SWEEP_BLOCKS_W-1:0] sweep_blocks;
  logic [WARM_W-1:0] quiet_blocks;
  logic [WARM_W-1:0] seed_blocks;

  // Drain sequencing
  cor_box_phase_e phase_r;
  logic [INST_W-1:0] head_inst;
  logic head_wants;
  logic loaded_match;
  logic new_block;
  logic grid_change;
  logic start;
  logic take_data;
  logic take;
  logic skip_stale;
  logic beat_restart;
  logic head_fresh;
  cor_box_tag_t dm_tag_r;
  cor_box_tag_t start_tag;
  cor_box_tag_t tag_nxt;
  cor_box_stats_t start_stats;
  logic pair_r;
  logic [FLIGHT_W-1:0] event_flight_r;
  logic [FLIGHT_W-1:0] record_flight_r;
  logic event_room;
  logic record_room;
  logic end_room;

  logic [DRAIN_LANES-1:0][ACC_W-1:0] drain_sums;

  // Stream ends
  logic [NUM_INST-1:0] end_pending_r;
  logic [NUM_INST-1:0] end_ready;

  assign drain_sums = i_drain.sum;

  // Take each block's settings when the engine starts it, one slot per block
  // number modulo the slot count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        started_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          started_r[inst] <= '0;
        end else if (i_block_start[inst]) begin
          started_r[inst] <= started_r[inst] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (i_block_start[inst] && !i_inst_restart[inst]) begin
        slot_cfg_r[inst][started_r[inst]].ndm <= i_inst_cfg[inst].ndm;
        slot_cfg_r[inst][started_r[inst]].dm0 <= i_inst_cfg[inst].dm0;
        slot_cfg_r[inst][started_r[inst]].dm_step <= i_inst_cfg[inst].dm_step;
        slot_cfg_r[inst][started_r[inst]].thresh <= i_inst_cfg[inst].snr_thresh;
        slot_cfg_r[inst][started_r[inst]].shift <= i_inst_cfg[inst].box_shift;
        slot_cfg_r[inst][started_r[inst]].warmup <= i_inst_cfg[inst].warmup;
      end
    end
  end

  // Settings and warm-up of the drain head's block
  assign head_inst = i_drain.inst;
  assign current_cfg = slot_cfg_r[head_inst][i_drain.block[BLOCK_SLOT_W-1:0]];
  assign new_block = !block_seen_r[head_inst] || (block_r[head_inst] != i_drain.block);
  assign grid_change = new_block && block_seen_r[head_inst] &&
      ({block_cfg_r[head_inst].ndm, block_cfg_r[head_inst].dm0, block_cfg_r[head_inst].dm_step} !=
       {current_cfg.ndm, current_cfg.dm0, current_cfg.dm_step});
  assign head_cfg = new_block ? current_cfg : block_cfg_r[head_inst];
  assign head_fresh = fresh_r[head_inst] || grid_change;
  assign warm_now = grid_change ? '0 : warm_r[head_inst];

  // Extend the warm-up of a tree trial by its sweep in whole blocks, so that
  // it searches only full sums. A direct trial's sweep is 0.
  assign sweep_blocks = SWEEP_BLOCKS_W'(i_drain.sweep[SWEEP_W-1:BLOCK_SAMPLES_LOG2]) +
      SWEEP_BLOCKS_W'(i_drain.sweep[BLOCK_SAMPLES_LOG2-1:0] != '0);
  assign quiet_blocks = WARM_W'(head_cfg.warmup) + WARM_W'(sweep_blocks);
  assign seed_blocks = ((head_cfg.warmup == '0) ? WARM_W'(1) : WARM_W'(head_cfg.warmup)) +
      WARM_W'(sweep_blocks);

  // Room for every event and record of the DMs in flight and of this one
  assign event_room = (ROOM_W'(i_event_level) + ROOM_W'(EVENTS_PER_DM) * ROOM_W'(event_flight_r) +
                       ROOM_W'(EVENTS_PER_DM + EVENTS_AFTER_ROWS)) <= ROOM_W'(EVENT_DEPTH);
  assign record_room = (ROOM_W'(i_wb_level) + ROOM_W'(RECORD_BEATS) * ROOM_W'(record_flight_r) +
                        ROOM_W'(RECORD_BEATS)) <= ROOM_W'(WB_DEPTH);
  assign end_room = (ROOM_W'(i_event_level) + ROOM_W'(EVENTS_PER_DM) * ROOM_W'(event_flight_r) +
                     ROOM_W'(EVENTS_AFTER_ROWS + 1)) <= ROOM_W'(EVENT_DEPTH);

  // Start a DM with its first beat once its record is loaded and its results
  // have room. A restarted instance starts nothing until its stream end has
  // gone out, while the other instances go on.
  assign head_wants = (phase_r == PHASE_IDLE) && i_drain_valid && !i_drain.stale;
  assign loaded_match = i_loaded && (i_loaded_inst == head_inst) && (i_loaded_dm == i_drain.dm);
  assign start = head_wants && loaded_match && !i_table_full && event_room && record_room &&
      !end_pending_r[head_inst];
  assign o_cancel = head_wants && i_loaded && !loaded_match;
  assign o_demand_valid = head_wants && !loaded_match;
  assign o_use = start;
  assign take_data = (phase_r == PHASE_DATA) && i_drain_valid;
  assign take = start || take_data;

  // Stale DMs pass straight through, with no record and no results
  assign skip_stale = (phase_r == PHASE_IDLE) && i_drain_valid && i_drain.stale;
  assign o_drain_ready = start || take_data || skip_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_r <= PHASE_IDLE;
      block_seen_r <= '0;
      fresh_r <= '1;
      pair_r <= 1'b0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        warm_r[inst] <= '0;
      end
    end else begin
      if (take && i_drain.last_of_dm) begin
        phase_r <= PHASE_IDLE;
      end else if (start) begin
        phase_r <= PHASE_DATA;
      end
      if (start) pair_r <= !pair_r;

      // Track blocks, fresh history and warm-up per instance
      if (start && new_block) begin
        block_seen_r[head_inst] <= 1'b1;
        if (grid_change) begin
          fresh_r[head_inst] <= 1'b1;
          warm_r[head_inst]  <= '0;
        end
      end
      if (take && i_drain.last_of_block && !tag_nxt.drop) begin
        fresh_r[i_drain.inst] <= 1'b0;
        if (warm_r[i_drain.inst] != '1) warm_r[i_drain.inst] <= warm_r[i_drain.inst] + 1'b1;
      end
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          fresh_r[inst] <= 1'b1;
          warm_r[inst] <= '0;
          block_seen_r[inst] <= 1'b0;
        end
      end
    end
  end

  // Context of a new DM. Every warm-up block seeds the statistics again.
  assign start_stats = head_fresh ? '0 : i_loaded_stats;

  always_comb begin
    start_tag = '0;
    start_tag.fresh = head_fresh;
    start_tag.seed = head_fresh || (warm_now < seed_blocks);
    start_tag.pair = pair_r;
    start_tag.inst = head_inst;
    start_tag.block = i_drain.block;
    start_tag.dm = i_drain.dm;
    start_tag.peak_ok = !grid_change && (warm_now >= quiet_blocks);
    start_tag.shift = head_cfg.shift;
    start_tag.thresh = head_cfg.thresh;
    start_tag.rsqrt = start_stats.rsqrt;
    start_tag.rsqrt_exp = start_stats.rsqrt_exp;
    start_tag.sweep = i_drain.sweep;
  end

  // A beat taken in the clock of a restart counts as stale
  assign beat_restart = i_inst_restart[start?head_inst : dm_tag_r.inst];

  always_comb begin
    tag_nxt = start ? start_tag : dm_tag_r;
    if (take && (i_drain.stale || beat_restart)) tag_nxt.drop = 1'b1;
    if (beat_restart) tag_nxt.cut = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (start && new_block) begin
      block_r[head_inst] <= i_drain.block;
      block_cfg_r[head_inst] <= current_cfg;
    end
    if (take || (phase_r == PHASE_DATA)) dm_tag_r <= tag_nxt;
    if (start) begin
      o_pair_mean[pair_r] <= start_stats.mean;
      o_pair_var[pair_r]  <= start_stats.variance;
    end
  end

  // Input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_in_valid <= 1'b0;
    end else begin
      o_in_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    o_in_tag <= tag_nxt;
    o_in_tag.first <= start;
    o_in_tag.last <= take && i_drain.last_of_dm;
    o_in_tag.row <= i_drain.row;
    o_in_tag.part <= i_drain.part;
    o_in_tag.last_of_block <= i_drain.last_of_block;
    o_in_mean <= start ? start_stats.mean : o_pair_mean[dm_tag_r.pair];
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      o_in_x[lane] <= drain_sums[lane];
    end
  end

  // DMs whose events or records are not all out yet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_flight_r  <= '0;
      record_flight_r <= '0;
    end else begin
      event_flight_r  <= event_flight_r + FLIGHT_W'(start) - FLIGHT_W'(i_dm_out);
      record_flight_r <= record_flight_r + FLIGHT_W'(start) - FLIGHT_W'(i_wb_record_done);
    end
  end

  // Send a stream end once nothing of the instance's old stream is left in
  // the pipeline, lowest instance first
  assign end_ready = end_pending_r & ~i_inst_busy &
      ~((phase_r == PHASE_DATA) ? (NUM_INST'(1) << dm_tag_r.inst) : '0);
  assign o_end_valid = (end_ready != '0) && end_room;

  always_comb begin
    o_end_inst = '0;
    for (int inst = NUM_INST - 1; inst >= 0; inst--) begin
      if (end_ready[inst]) o_end_inst = INST_W'(inst);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending_r <= '0;
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          end_pending_r[inst] <= 1'b1;
        end else if (i_end_taken && (o_end_inst == INST_W'(inst))) begin
          end_pending_r[inst] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Each slot holds the settings of the block that reads it, so the engine is
  // never a whole slot count of blocks ahead
  logic [TIME_W-1:0] started_block_r[NUM_INST];
  logic [TIME_W-1:0] slot_block_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOTS-1:0] slot_written_r[NUM_INST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        started_block_r[inst] <= '0;
        slot_written_r[inst]  <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          started_block_r[inst] <= '0;
          slot_written_r[inst]  <= '0;
        end else if (i_block_start[inst]) begin
          started_block_r[inst] <= started_block_r[inst] + 1'b1;
          slot_block_r[inst][started_r[inst]] <= started_block_r[inst];
          slot_written_r[inst][started_r[inst]] <= 1'b1;
        end
      end
    end
  end

  a_slot_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && new_block |-> slot_written_r[head_inst][i_drain.block[BLOCK_SLOT_W-1:0]] &&
      (slot_block_r[head_inst][i_drain.block[BLOCK_SLOT_W-1:0]] == i_drain.block));

  // No trial starts a searched DM in its warm-up of W + ceil(sweep / 256)
  // blocks, counted here without saturation from the restart or the DM-grid
  // change
  int blocks_done_r[NUM_INST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        blocks_done_r[inst] <= 0;
      end
    end else begin
      if (start && grid_change) blocks_done_r[head_inst] <= 0;
      if (take && i_drain.last_of_block && !tag_nxt.drop) begin
        blocks_done_r[i_drain.inst] <= blocks_done_r[i_drain.inst] + 1;
      end
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) blocks_done_r[inst] <= 0;
      end
    end
  end

  a_no_warm_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && start_tag.peak_ok |->
      blocks_done_r[head_inst] >= int'(head_cfg.warmup) + (int'(i_drain.sweep) + 255) / 256);

  // Every warm-up block seeds the statistics again
  a_warm_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !grid_change && blocks_done_r[head_inst] <
      ((head_cfg.warmup == '0) ? 1 : int'(head_cfg.warmup)) + (int'(i_drain.sweep) + 255) / 256 |->
      start_tag.seed);

  // Stale beats make no record demand
  a_stale_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !i_drain.stale);

  // A DM starts with its first row and part, stale beats pass one by one
  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_r == PHASE_IDLE && i_drain_valid && !i_drain.stale |-> i_drain.row == '0 && i_drain.part == '0);

  // A stream end leaves only after every event of its instance's old stream
  a_end_after_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_end_taken |-> o_end_valid && !i_inst_busy[o_end_inst] &&
      !((phase_r == PHASE_DATA) && (dm_tag_r.inst == o_end_inst)));

  // A restarted instance starts no DM before its stream end
  a_end_first :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !end_pending_r[head_inst]);

  // Drain beats of a DM arrive in row and part order
  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_data |-> i_drain.inst == dm_tag_r.inst && i_drain.dm == dm_tag_r.dm);

  // At most two DMs are between their start and their last results, so two
  // statistics slots suffice
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) event_flight_r <= 3'd2 && record_flight_r <= 3'd2);
`endif

endmodule
