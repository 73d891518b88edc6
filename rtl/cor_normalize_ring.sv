// Normalizer corner turn and filterbank ring writer

module cor_normalize_ring
  import cor_pkg::*;
  import cor_normalize_pkg::*;
#(
    parameter int INST = 0
) (
    input logic clk,
    input logic rst_n,

    // Normalized samples, channel-major
    input logic i_valid,
    input logic [FFT_LANES-1:0][SAMPLE_W-1:0] i_sample,
    input logic [4:0] i_time,
    input logic [STATS_ADDR_W-1:0] i_group,
    input logic i_eos,
    input logic i_zero_dm,

    input logic i_running,
    input logic i_restart,
    input cor_window_t i_window,
    input logic [TIME_W-1:0] i_oldest_sample,
    input logic i_fetch_busy,

    // Memory write client
    output logic o_wr_req_valid,
    input logic i_wr_req_ready,
    output cor_mem_req_t o_wr_req,
    output logic o_wr_data_valid,
    input logic i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data,
    input logic i_wr_resp_valid,
    // Error responses fault the instance in the register block
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_wr_resp_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_wr_req_fault,

    output logic [TIME_W-1:0] o_ring_samples,
    output logic o_overrun
);

  localparam int BANKS = TILE_SAMPLES;
  localparam int GROUP_CNT_W = STATS_ADDR_W + 1;
  localparam int PREFETCH = 4;
  localparam int PREFETCH_W = $clog2(PREFETCH);
  localparam int TRACK_W = $clog2(OUTSTANDING_MAX);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BEATS_W = $clog2(PAGE_BYTES / BEAT_BYTES);
  localparam int MEAN_DELAY = 4;

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_REQ,
    WRITER_DATA
  } writer_state_e;

  // Corner turn
  logic [1:0][GROUP_CNT_W-1:0] tile_groups_r;
  logic [GROUP_CNT_W-1:0] groups;
  logic [1:0] ready_r;
  logic flip;
  logic flip_r;
  logic write_half;
  logic fill_half_r;
  logic read_half_r;
  logic [4:0] turn_time;
  logic tile_done;
  logic overtake;
  logic overtaken_r;
  logic [MEAN_DELAY-1:0] done_delay_r;
  logic [MEAN_DELAY-1:0] done_half_r;
  logic signed [TILE_SAMPLES-1:0][ZDM_QUOTIENT_W:0] mean;
  logic [BANKS-1:0][TURN_WORD_W-1:0] bank_rd;

  // Writer
  writer_state_e state_r;
  logic faulted_r;
  logic hold_r;
  logic stopped_r;
  cor_window_t window_r;
  logic window_kept;
  logic flushing;
  logic [TILE_W-1:0] tile_r;
  logic [$clog2(RING_TILES)-1:0] slot_r;
  logic [AXI_ADDR_W-1:0] tile_addr_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [GROUP_CNT_W-1:0] sent_r;
  logic [GROUP_CNT_W-1:0] burst_left_r;
  logic [GROUP_CNT_W-1:0] remaining;
  logic [GROUP_CNT_W-1:0] page_left;
  logic [GROUP_CNT_W-1:0] burst_beats;
  logic start_tile;
  logic overrun;
  logic overrun_r;
  logic req_take;
  logic data_take;
  logic burst_end;
  logic tile_end;
  logic resolve;
  logic signed [TIME_W:0] overwritten_r;
  logic prefetched;

  // Prefetch of ring beats
  logic [GROUP_CNT_W-1:0] read_beat_r;
  logic read_active_r;
  logic read_issue;
  logic read_valid_r;
  logic read_valid2_r;
  logic [AXI_DATA_W-1:0] read_data;
  logic [AXI_DATA_W-1:0] read_data_r;
  logic [AXI_DATA_W-1:0] centred;
  logic [PREFETCH-1:0][AXI_DATA_W-1:0] fifo_r;
  logic [PREFETCH_W-1:0] fifo_head_r;
  logic [PREFETCH_W-1:0] fifo_tail_r;
  logic [PREFETCH_W:0] fifo_level_r;
  logic fifo_pop;
  logic flush_r;

  // Response tracking
  logic [OUTSTANDING_MAX-1:0] last_r;
  logic [TRACK_W-1:0] track_head_r;
  logic [TRACK_W-1:0] track_tail_r;
  logic [TRACK_W:0] track_level_r;
  logic [TRACK_W:0] stale_r;
  logic resp_live;
  logic [TILE_W-1:0] acked_tiles_r;

  // A restarted stream fills first the half after the old stream's last sample,
  // so that a full tile of the old stream can still be written out behind it
  assign flip = i_restart ? fill_half_r : flip_r;
  assign write_half = i_time[4] ^ flip;
  assign turn_time = {write_half, i_time[3:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_r <= 1'b0;
      fill_half_r <= 1'b0;
    end else begin
      flip_r <= flip;
      if (i_valid && i_eos) begin
        fill_half_r <= write_half ^ (i_time[3:0] == 4'(BANKS - 1));
      end
    end
  end

  // Write samples into the bank of their position in the tile
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    cor_ram_1r1w #(
        .DEPTH(TURN_DEPTH),
        .WIDTH(TURN_WORD_W)
    ) u_turn (
        .clk(clk),
        .i_wr_en(i_valid && (i_time[3:0] == 4'(bank))),
        .i_wr_addr({write_half, i_group}),
        .i_wr_data(i_sample),
        .i_rd_en(read_issue),
        .i_rd_addr({read_half_r, read_beat_r[STATS_ADDR_W-1:0]}),
        .o_rd_data(bank_rd[bank])
    );
  end

  // Sum each sample over its channels for zero-DM
  cor_normalize_zero_dm u_zero_dm (
      .clk(clk),
      .rst_n(rst_n),
      .i_enable(i_zero_dm),
      .i_valid(i_valid),
      .i_sample(i_sample),
      .i_time(turn_time),
      .i_group(i_group),
      .i_eos(i_eos),
      .i_read_half(read_half_r),
      .o_mean(mean)
  );

  // Mark a tile full once the mean of its sixteenth sample is known
  assign tile_done = i_valid && i_eos && (i_time[3:0] == 4'(BANKS - 1));

  // A restarted stream that fills its first tile before the old stream's
  // tiles have gone out overtakes them, and they are dropped, because its
  // next sample refills their half
  assign overtake  = hold_r && tile_done;

  // Drop at a restart only the tiles outside the restarted stream's first half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_delay_r <= '0;
    end else begin
      done_delay_r[0] <= tile_done && !(resolve && (write_half != flip_r));
      for (int stage = 1; stage < MEAN_DELAY; stage++) begin
        done_delay_r[stage] <= done_delay_r[stage-1] && !(resolve && (done_half_r[stage-1] != flip_r));
      end
    end
  end

  always_ff @(posedge clk) begin
    done_half_r <= {done_half_r[MEAN_DELAY-2:0], write_half};
  end

  // Keep each half's beat count, since a restarted stream may bring another C
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_groups_r <= {2{GROUP_CNT_W'(1)}};
      ready_r <= '0;
    end else begin
      if (tile_done) begin
        tile_groups_r[write_half] <= GROUP_CNT_W'(i_group) + GROUP_CNT_W'(1);
      end
      for (int half = 0; half < 2; half++) begin
        if ((resolve || overtake) && (half[0] != flip_r)) begin
          ready_r[half] <= 1'b0;
        end else if (done_delay_r[MEAN_DELAY-1] && (done_half_r[MEAN_DELAY-1] == half[0])) begin
          ready_r[half] <= 1'b1;
        end else if (tile_end && (read_half_r == half[0])) begin
          ready_r[half] <= 1'b0;
        end
      end
    end
  end

  // Read the halves in turn, the restarted stream from its first half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_half_r <= 1'b0;
    end else if (resolve) begin
      read_half_r <= flip_r;
    end else if (tile_end) begin
      read_half_r <= !read_half_r;
    end
  end

  // Split the tile into bursts of at most 64 beats that stay inside a 4 KB page
  assign groups = tile_groups_r[read_half_r];
  assign remaining = groups - sent_r;
  assign page_left = GROUP_CNT_W'(PAGE_BYTES / BEAT_BYTES) -
      GROUP_CNT_W'(addr_r[BEAT_SHIFT+:PAGE_BEATS_W]);
  assign burst_beats = (remaining < page_left) ? remaining : page_left;

  // A restart of a running stream first writes out the old stream's full
  // tiles. The old stream has no block left to protect, so they skip the
  // overrun check, which already follows the restarted stream.
  assign window_kept = (i_window == window_r);
  assign flushing = hold_r && i_running && !stopped_r && !faulted_r && window_kept && !overtake &&
      !overtaken_r;

  // A window that moves at a restart takes effect before the restart reaches
  // the corner turn, so from then on no tile of the old stream is started.
  assign start_tile = (state_r == WRITER_IDLE) && ready_r[read_half_r] && i_running &&
      !stopped_r && !faulted_r && window_kept && (!hold_r || flushing) && !i_fetch_busy &&
      (track_level_r + stale_r < (TRACK_W + 1)'(OUTSTANDING_MAX));

  // Compare the first sample that the tile overwrites with the oldest sample
  // still needed. The offset by the ring length is held in a register, so the
  // input goes straight into the comparator.
  assign overrun = start_tile && !hold_r && !overwritten_r[TIME_W] &&
      (overwritten_r[TIME_W-1:0] >= i_oldest_sample);
  assign req_take = o_wr_req_valid && i_wr_req_ready;
  assign data_take = o_wr_data_valid && i_wr_data_ready;
  assign burst_end = data_take && (burst_left_r == GROUP_CNT_W'(1));
  assign tile_end = burst_end && (sent_r + GROUP_CNT_W'(1) == groups);
  assign resolve = hold_r && (state_r == WRITER_IDLE) &&
      !(flushing && (ready_r[read_half_r] || (done_delay_r != '0)));

  // Walk tiles, bursts and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= WRITER_IDLE;
      faulted_r <= 1'b0;
      hold_r <= 1'b0;
      stopped_r <= 1'b1;
      overtaken_r <= 1'b0;
      window_r <= '0;
      tile_r <= '0;
      overwritten_r <= -(TIME_W + 1)'(RING_SAMPLES);
      slot_r <= '0;
      tile_addr_r <= '0;
      addr_r <= '0;
      sent_r <= '0;
      burst_left_r <= '0;
    end else begin
      if (i_restart) begin
        hold_r <= 1'b1;
      end else if (resolve) begin
        hold_r <= 1'b0;
      end

      // A stop or fault drops the tiles that the stream leaves behind, and
      // they stay unwritten until the restart of the next stream resolves
      if (!i_running) begin
        stopped_r <= 1'b1;
      end else if (resolve) begin
        stopped_r <= 1'b0;
      end

      if (resolve) begin
        overtaken_r <= 1'b0;
      end else if (overtake) begin
        overtaken_r <= 1'b1;
      end

      if (resolve) begin
        window_r <= i_window;
      end

      // Start the restarted stream at tile 0 of its window
      if (resolve) begin
        faulted_r <= 1'b0;
        tile_r <= '0;
        overwritten_r <= -(TIME_W + 1)'(RING_SAMPLES);
        slot_r <= '0;
        tile_addr_r <= i_window.base;
      end else if (overrun || i_wr_req_fault) begin
        faulted_r <= 1'b1;
      end

      // Load the tile's address and count even when it overruns, so that
      // the oldest-sample input reaches only the few control registers
      unique case (state_r)
        WRITER_IDLE: begin
          if (start_tile) begin
            state_r <= overrun ? WRITER_IDLE : WRITER_REQ;
            addr_r  <= tile_addr_r;
            sent_r  <= '0;
          end
        end
        WRITER_REQ: begin
          if (req_take) begin
            state_r <= WRITER_DATA;
            burst_left_r <= burst_beats;
          end
        end
        default: begin
          if (data_take) begin
            burst_left_r <= burst_left_r - GROUP_CNT_W'(1);
            sent_r <= sent_r + GROUP_CNT_W'(1);
            addr_r <= addr_r + AXI_ADDR_W'(BEAT_BYTES);
          end

          // Step the next tile's address here, so that no add lies between
          // the registered window base and the request address
          if (tile_end) begin
            state_r <= WRITER_IDLE;
            tile_r <= tile_r + TILE_W'(1);
            overwritten_r <= $signed(
                (TIME_W + 1)'({tile_r + TILE_W'(1), 4'b0})
            ) - (TIME_W + 1)'(RING_SAMPLES);
            slot_r <= slot_r + 1'b1;
            tile_addr_r <= (slot_r == '1) ? window_r.base :
                tile_addr_r + (AXI_ADDR_W'(groups) << BEAT_SHIFT);
          end else if (burst_end) begin
            // A stop or fault abandons the rest of the tile between bursts
            state_r <= (hold_r && !flushing) ? WRITER_IDLE : WRITER_REQ;
          end
        end
      endcase
    end
  end

  // Ask only once the prefetch holds enough beats to stream the burst without a gap
  assign prefetched = (fifo_level_r == (PREFETCH_W + 1)'(PREFETCH)) ||
      (GROUP_CNT_W'(fifo_level_r) >= burst_beats);
  assign o_wr_req_valid = (state_r == WRITER_REQ) && prefetched && rst_n;
  assign o_wr_req.addr = addr_r;
  assign o_wr_req.len = AXI_LEN_W'(burst_beats - GROUP_CNT_W'(1));
  assign o_wr_req.owner = cor_owner_e'(INST);

  // Report an overrun from a register, one clock after the refused write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_r <= 1'b0;
    end else begin
      overrun_r <= overrun;
    end
  end

  assign o_overrun = overrun_r;

  // Read the tile ahead of the memory manager
  assign read_issue = read_active_r && !flush_r && (read_beat_r != groups) &&
      ((fifo_level_r + (PREFETCH_W + 1)'(read_valid_r) + (PREFETCH_W + 1)'(read_valid2_r)) <
      (PREFETCH_W + 1)'(PREFETCH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active_r <= 1'b0;
      read_beat_r <= '0;
      read_valid_r <= 1'b0;
      read_valid2_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      read_valid_r  <= read_issue;
      read_valid2_r <= read_valid_r && !flush_r;
      if (start_tile) begin
        read_active_r <= !overrun;
        read_beat_r   <= '0;
      end else if (tile_end || (burst_end && hold_r && !flushing)) begin
        read_active_r <= 1'b0;
      end else if (read_issue) begin
        read_beat_r <= read_beat_r + GROUP_CNT_W'(1);
      end
      flush_r <= burst_end && hold_r && !flushing && !tile_end;
    end
  end

  // Byte 16 j + s of a beat is channel j of sample s
  always_comb begin
    for (int channel = 0; channel < FFT_LANES; channel++) begin
      for (int sample = 0; sample < BANKS; sample ++) begin
        read_data[SAMPLE_W*(BANKS*channel+sample)+:SAMPLE_W] =
            bank_rd[sample][SAMPLE_W*channel+:SAMPLE_W];
      end
    end
  end

  // Register the corner turn output, then subtract each sample's mean
  always_ff @(posedge clk) begin
    read_data_r <= read_data;
  end

  always_comb begin
    for (int channel = 0; channel < FFT_LANES; channel++) begin
      for (int sample = 0; sample < BANKS; sample ++) begin
        logic signed [ZDM_QUOTIENT_W+1:0] value;
        value = (ZDM_QUOTIENT_W + 2)'($signed(read_data_r[SAMPLE_W*(BANKS*channel+sample)+:SAMPLE_W]
                                      )) - (ZDM_QUOTIENT_W + 2)'($signed(mean[sample]));
        if (value > (ZDM_QUOTIENT_W + 2)'(127)) begin
          centred[SAMPLE_W*(BANKS*channel+sample)+:SAMPLE_W] = SAMPLE_W'(127);
        end else if (value < -(ZDM_QUOTIENT_W + 2)'(128)) begin
          centred[SAMPLE_W*(BANKS*channel+sample)+:SAMPLE_W] = SAMPLE_W'(-128);
        end else begin
          centred[SAMPLE_W*(BANKS*channel+sample)+:SAMPLE_W] = SAMPLE_W'(value);
        end
      end
    end
  end

  assign fifo_pop = data_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_level_r <= '0;
    end else if (flush_r) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_level_r <= '0;
    end else begin
      if (read_valid2_r) begin
        fifo_tail_r <= fifo_tail_r + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_r <= fifo_head_r + 1'b1;
      end
      fifo_level_r <= fifo_level_r + (PREFETCH_W + 1)'(read_valid2_r) - (PREFETCH_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid2_r) begin
      fifo_r[fifo_tail_r] <= centred;
    end
  end

  assign o_wr_data_valid = (state_r == WRITER_DATA) && (fifo_level_r != '0) && rst_n;
  assign o_wr_data = fifo_r[fifo_head_r];

  // Count tiles whose every burst has its response
  assign resp_live = (stale_r == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_head_r <= '0;
      track_tail_r <= '0;
      track_level_r <= '0;
      stale_r <= '0;
      acked_tiles_r <= '0;
    end else if (resolve) begin
      // Responses still owed to the old stream are dropped as they arrive
      track_head_r <= '0;
      track_tail_r <= '0;
      track_level_r <= '0;
      stale_r <= stale_r + track_level_r - (TRACK_W + 1)'(i_wr_resp_valid);
      acked_tiles_r <= '0;
    end else begin
      if (req_take) begin
        last_r[track_tail_r] <= (burst_beats == remaining);
        track_tail_r <= track_tail_r + 1'b1;
      end
      if (i_wr_resp_valid && !resp_live) begin
        stale_r <= stale_r - 1'b1;
      end else if (i_wr_resp_valid || i_wr_req_fault) begin
        track_head_r <= track_head_r + 1'b1;
        if (last_r[track_head_r] && i_wr_resp_valid) begin
          acked_tiles_r <= acked_tiles_r + TILE_W'(1);
        end
      end
      track_level_r <= track_level_r + (TRACK_W + 1)'(req_take) -
          (TRACK_W + 1)'((i_wr_resp_valid && resp_live) || (i_wr_req_fault && !i_wr_resp_valid));
    end
  end

  // Report no sample until the restarted stream writes its own
  assign o_ring_samples = hold_r ? '0 : {acked_tiles_r, 4'b0};

`ifndef SYNTHESIS
  // The burst's data is buffered ahead, so valid never drops inside a burst
  a_data_steady :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == WRITER_DATA) |-> o_wr_data_valid);

  // A request never crosses a 4 KB page and never exceeds 64 beats
  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_wr_req_valid |-> (burst_beats != '0) && (burst_beats <= GROUP_CNT_W'(BURST_MAX_BEATS)) &&
      ((addr_r[11:0] + (12 + 1)'({burst_beats, 6'b0}) - 1) >> 12) == 0);

  // The request holds until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  // The prefetch buffer never overflows
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level_r <= (PREFETCH_W + 1)'(PREFETCH));

  // A tile is never refilled before it has been written out
  a_turn_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid && (i_time[3:0] == 4'd0) && (i_group == '0) |-> !ready_r[write_half]);

  // Count the full tiles not yet written in whole
  logic [2:0] owed_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_r <= '0;
    end else if (resolve) begin
      owed_r <= 3'(overtake || overtaken_r);
    end else begin
      owed_r <= owed_r + 3'(tile_done) - 3'(tile_end);
    end
  end

  // A restart of a running stream drops no full tile of the old stream
  // unless the restarted stream overtakes it
  a_restart_keeps_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve && i_running && !stopped_r && !faulted_r && window_kept && !overtake && !overtaken_r |->
      (owed_r == '0) && (ready_r == '0));

  // The restarted stream's first tile survives the end of the restart
  a_restart_new_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && resolve && (overtake || overtaken_r) |=> ready_r[read_half_r] || (done_delay_r != '0));

  // An overrun is the first write at or past the oldest needed sample plus the ring
  a_overrun_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_tile && !hold_r |->
      overrun == ((TIME_W + 1)'({tile_r, 4'b0}) >= (TIME_W + 1)'(i_oldest_sample) +
      (TIME_W + 1)'(RING_SAMPLES)));

  // The overrun port follows the refused write by one clock
  a_overrun_port :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && overrun |=> o_overrun);

  a_overrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n) o_overrun |-> $past(overrun));

  // The overwritten sample keeps pace with the tile
  a_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) overwritten_r == $signed(
      (TIME_W + 1)'({tile_r, 4'b0})
  ) - (TIME_W + 1)'(RING_SAMPLES));

  // Track each tile's offset in the window
  logic [AXI_ADDR_W-1:0] offset_r;

  always_ff @(posedge clk) begin
    if (!rst_n || resolve) begin
      offset_r <= '0;
    end else if (tile_end) begin
      offset_r <= (slot_r == '1) ? '0 : offset_r + (AXI_ADDR_W'(groups) << BEAT_SHIFT);
    end
  end

  // A tile starts at its offset from the stream's window base
  a_tile_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_tile |-> (tile_addr_r == window_r.base + offset_r));
`endif

endmodule
