// Detector integration context

module cor_detect_context
  import cor_pkg::*;
  import cor_detect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel power, natural order
    input logic i_valid,
    input logic [FFT_LANES-1:0][POWER_W-1:0] i_power,
    input logic i_sof,
    input logic i_eof,
    input logic [FRAME_W-1:0] i_frame,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic i_excise,

    // Channelizer epoch, which moves on ahead of the frames in the FFT
    input logic [EPOCH_W-1:0] i_chan_epoch,

    // Instance control, of the configuration only N_t and N_f are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_inst_state_e i_state,
    input logic i_restart,

    // Restart passed on once the old stream's last sample is out
    output logic o_restart,

    output logic o_pow_valid,
    output cor_pow_beat_t o_pow,
    output logic o_excise_event,
    output logic [FRAME_W-1:0] o_start_frame
);

  // Fields that travel with a beat and then with its group
  typedef struct packed {
    logic [ACC_ADDR_W-1:0] group;
    logic first_frame;
    logic close;
    logic excise;
    logic [TIME_W-1:0] sample;
  } group_info_t;

  // Fields that the accumulation keeps after the read
  typedef struct packed {
    logic [ACC_ADDR_W-1:0] group;
    logic first_frame;
  } acc_info_t;

  typedef logic [FFT_LANES-1:0][GROUP_W-1:0] group_sum_t;
  typedef logic [FFT_LANES-1:0][POW_W-1:0] acc_word_t;

  // Stream control
  logic running;
  logic epoch_change;
  logic start;
  logic kill;
  logic take;
  logic armed_r;
  logic active_r;
  logic in_frame_r;
  logic mode_end;
  logic cut;
  logic tail_busy;
  logic restart_pending;
  logic restart_pass;
  logic restart_wait_r;
  logic restart_out_r;
  logic [FRAME_W-1:0] start_frame_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [NF_W-1:0] nf_r;
  logic [NT_W-1:0] nt_r;
  logic [POS_W:0] nf_twice_r;
  logic [POS_W:0] nf_thrice_r;

  // Frame and sample position
  logic [NT_W-1:0] frame_index_r;
  logic [TIME_W-1:0] sample_r;
  logic excise_r;
  logic [GROUP_BEAT_W-1:0] group_beat_r;
  logic [ACC_ADDR_W-1:0] group_r;
  logic [NT_W-1:0] frame_index;
  logic [GROUP_BEAT_W-1:0] group_beat;
  logic [ACC_ADDR_W-1:0] group;
  logic last_of_group;
  logic last_frame;
  logic excise_now;

  // Channel summer
  logic [FFT_LANES-1:0][1:0] lane_channel;
  logic [FFT_LANES-1:0][PART_W-1:0] part;
  logic part_valid_r;
  logic part_first_r;
  logic part_last_r;
  logic [FFT_LANES-1:0][PART_W-1:0] part_r;
  group_info_t part_info_r;
  logic group_valid_r;
  group_sum_t group_sum_r;
  group_info_t group_info_r;

  // Integrator memory pipeline
  logic acc_read;
  logic ram_rd_en;
  logic [ACC_ADDR_W-1:0] ram_rd_addr;
  logic read_valid_r;
  group_sum_t read_sum_r;
  acc_info_t read_info_r;
  acc_word_t ram_rd_data;
  logic old_valid_r;
  acc_word_t old_r;
  group_sum_t old_sum_r;
  acc_info_t old_info_r;
  logic write_valid_r;
  logic [ACC_ADDR_W-1:0] write_addr_r;
  acc_word_t write_data_r;
  logic pow_valid_r;
  cor_pow_beat_t pow_r;

  // Emission walk over the groups of a finished sample
  logic walk_start;
  logic walk_active_r;
  logic [ACC_ADDR_W-1:0] walk_group_r;
  logic [ACC_ADDR_W-1:0] walk_last_r;
  logic [TIME_W-1:0] walk_sample_r;
  logic walk_excise_r;
  logic walk_read_valid_r;
  logic [ACC_ADDR_W-1:0] walk_read_group_r;
  logic walk_read_last_r;
  logic [TIME_W-1:0] walk_read_sample_r;
  logic walk_read_excise_r;

  // Start, stop and restart
  assign running = (i_state == INST_RUNNING);
  assign epoch_change = active_r && (i_epoch != epoch_r);
  assign start = i_valid && i_sof && running && !i_restart && (armed_r || epoch_change);
  // A stream that ends at a mode change still finishes the groups in flight,
  // while a stop, a fault or any other restart cuts them at once
  assign mode_end = active_r && (i_chan_epoch != epoch_r);
  assign cut = i_restart && !mode_end;
  assign kill = !running || cut;
  assign take = i_valid && running && !i_restart &&
      (i_sof ? (start || active_r) : (active_r && in_frame_r));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      active_r <= 1'b0;
      in_frame_r <= 1'b0;
    end else begin
      // A held restart arms the new stream only once it is passed on, so the
      // walk of the old stream's last sample never meets the new stream's
      if (!running) begin
        armed_r  <= 1'b0;
        active_r <= 1'b0;
      end else if (restart_pass) begin
        armed_r  <= 1'b1;
        active_r <= 1'b0;
      end else if (i_restart) begin
        armed_r  <= 1'b0;
        active_r <= 1'b0;
      end else if (start) begin
        armed_r  <= 1'b0;
        active_r <= 1'b1;
      end

      if (kill || i_restart) begin
        in_frame_r <= 1'b0;
      end else if (take) begin
        in_frame_r <= !i_eof;
      end
    end
  end

  // Capture the stream settings, which follow the configuration until the stream starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_frame_r <= '0;
      epoch_r <= '0;
      nf_r <= NF_W'(1);
      nt_r <= NT_W'(1);
      nf_twice_r <= '0;
      nf_thrice_r <= '0;
    end else begin
      if (start) begin
        start_frame_r <= i_frame;
        epoch_r <= i_epoch;
      end
      if (!active_r) begin
        nf_r <= i_cfg.nf;
        nt_r <= i_cfg.nt;
        nf_twice_r <= (POS_W + 1)'(i_cfg.nf) << 1;
        nf_thrice_r <= (POS_W + 1)'(i_cfg.nf) + ((POS_W + 1)'(i_cfg.nf) << 1);
      end
    end
  end

  // Hold the restart of a mode change until the old stream's last whole
  // sample has gone out, so that the units after the detector see the whole
  // old stream. The restart reaches the detector just after the last old-mode
  // frame, before the walk of that frame's sample ends. A sample is whole once
  // its closing group is in flight, and the new stream closes none before its
  // first frame has passed.
  assign tail_busy = (part_valid_r && part_info_r.close) || (group_valid_r && group_info_r.close) ||
      walk_active_r || walk_read_valid_r || pow_valid_r;
  assign restart_pending = i_restart || restart_wait_r;
  assign restart_pass = restart_pending && (cut || !tail_busy) && running;

  // A restart that cuts goes on in its own clock, as the configuration changes
  // with it. A held one goes on in the clock after the last power beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_wait_r <= 1'b0;
      restart_out_r  <= 1'b0;
    end else begin
      restart_wait_r <= restart_pending && !cut && tail_busy && running;
      restart_out_r  <= restart_pass && !cut;
    end
  end

  assign o_restart = ((cut && running) || restart_out_r) && rst_n;

  // Position of this beat, a new stream starting from zero
  assign frame_index = start ? '0 : frame_index_r;
  assign group_beat = i_sof ? '0 : group_beat_r;
  assign group = i_sof ? '0 : group_r;
  assign last_of_group = (NF_W'(group_beat) == nf_r - NF_W'(1)) || i_eof;
  assign last_frame = (frame_index == nt_r - NT_W'(1));
  assign excise_now = (start ? 1'b0 : excise_r) || i_excise;

  // Advance frame and sample counts at the end of each frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_index_r <= '0;
      sample_r <= '0;
      excise_r <= 1'b0;
      group_beat_r <= '0;
      group_r <= '0;
    end else begin
      if (start) begin
        frame_index_r <= '0;
        sample_r <= '0;
        excise_r <= 1'b0;
      end

      if (take && i_eof) begin
        if (last_frame) begin
          frame_index_r <= '0;
          sample_r <= sample_r + TIME_W'(1);
          excise_r <= 1'b0;
        end else begin
          frame_index_r <= frame_index + NT_W'(1);
          excise_r <= excise_now;
        end
      end

      if (take) begin
        if (last_of_group) begin
          group_beat_r <= '0;
          group_r <= group + ACC_ADDR_W'(1);
        end else begin
          group_beat_r <= group_beat + GROUP_BEAT_W'(1);
          group_r <= group;
        end
      end
    end
  end

  // Map each lane to its instance channel in the group
  always_comb begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [POS_W:0] position;
      position = ((POS_W + 1)'(group_beat) << 2) + (POS_W + 1)'(lane);
      lane_channel[lane] = 2'(position >= (POS_W + 1)'(nf_r)) +
          2'(position >= nf_twice_r) + 2'(position >= nf_thrice_r);
    end
  end

  // Sum the lanes of each instance channel
  always_comb begin
    for (int channel = 0; channel < FFT_LANES; channel++) begin
      part[channel] = '0;
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        if (lane_channel[lane] == 2'(channel)) begin
          part[channel] = part[channel] + PART_W'(i_power[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      part_r <= part;
      part_first_r <= (group_beat == '0);
      part_last_r <= last_of_group;
      part_info_r.group <= group;
      part_info_r.first_frame <= (frame_index == '0);
      part_info_r.close <= i_eof && last_frame;
      part_info_r.excise <= excise_now;
      part_info_r.sample <= sample_r;
    end
  end

  // Add the beats of a group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= part_valid_r && part_last_r && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_r) begin
      for (int channel = 0; channel < FFT_LANES; channel++) begin
        group_sum_r[channel] <= (part_first_r ? '0 : group_sum_r[channel]) +
            GROUP_W'(part_r[channel]);
      end
      group_info_r <= part_info_r;
    end
  end

  // Read the group's running sum, which the first frame of a sample does not need
  assign acc_read = group_valid_r && !group_info_r.first_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_r <= 1'b0;
      old_valid_r  <= 1'b0;
    end else begin
      read_valid_r <= group_valid_r && !kill;
      old_valid_r  <= read_valid_r && !kill;
    end
  end

  always_ff @(posedge clk) begin
    read_sum_r <= group_sum_r;
    read_info_r.group <= group_info_r.group;
    read_info_r.first_frame <= group_info_r.first_frame;
  end

  // Walk the groups of a sample once the last group of its last frame is read.
  // The first group is read 3 clocks before that group is written back, which
  // is safe because a frame has at least 4 groups and the next frame of the
  // sample reads nothing, while the frame after it reads only after the walk.
  assign walk_start = group_valid_r && group_info_r.close && !kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_r <= 1'b0;
      walk_read_valid_r <= 1'b0;
    end else begin
      walk_read_valid_r <= walk_active_r && !kill;
      if (walk_start) begin
        walk_active_r <= 1'b1;
      end else if (kill || (walk_group_r == walk_last_r)) begin
        walk_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_group_r  <= '0;
      walk_last_r   <= group_info_r.group;
      walk_sample_r <= group_info_r.sample;
      walk_excise_r <= group_info_r.excise;
    end else if (walk_active_r) begin
      walk_group_r <= walk_group_r + ACC_ADDR_W'(1);
    end
    walk_read_group_r  <= walk_group_r;
    walk_read_last_r   <= (walk_group_r == walk_last_r);
    walk_read_sample_r <= walk_sample_r;
    walk_read_excise_r <= walk_excise_r;
  end

  assign ram_rd_en   = walk_active_r || acc_read;
  assign ram_rd_addr = walk_active_r ? walk_group_r : group_info_r.group;

  cor_ram_1r1w #(
      .DEPTH(ACC_DEPTH),
      .WIDTH(ACC_WORD_W)
  ) u_acc (
      .clk(clk),
      .i_wr_en(write_valid_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(write_data_r),
      .i_rd_en(ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // Register the memory output
  always_ff @(posedge clk) begin
    old_r <= ram_rd_data;
    old_sum_r <= read_sum_r;
    old_info_r <= read_info_r;
  end

  // Add the frame, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= old_valid_r && !kill;
    end
  end

  always_ff @(posedge clk) begin
    write_addr_r <= old_info_r.group;
    for (int channel = 0; channel < FFT_LANES; channel++) begin
      logic [POW_W:0] sum;
      sum = (old_info_r.first_frame ? '0 : (POW_W + 1)'(old_r[channel])) +
          (POW_W + 1)'(old_sum_r[channel]);
      write_data_r[channel] <= sum[POW_W] ? '1 : sum[POW_W-1:0];
    end
  end

  // Emit the finished sample, one group of 4 channels a clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pow_valid_r <= 1'b0;
    end else begin
      pow_valid_r <= walk_read_valid_r && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_read_valid_r) begin
      pow_r.power <= ram_rd_data;
      pow_r.chan <= CHAN_W'(walk_read_group_r) << 2;
      pow_r.sample <= walk_read_sample_r;
      pow_r.sos <= (walk_read_group_r == '0);
      pow_r.eos <= walk_read_last_r;
      pow_r.excise <= walk_read_excise_r;
    end
  end

  // Hold the output low from the first clock of a reset, not only from its first edge
  assign o_pow_valid = pow_valid_r && rst_n;
  assign o_pow = pow_r;
  assign o_excise_event = o_pow_valid && pow_r.sos && pow_r.excise;
  assign o_start_frame = start_frame_r;

`ifndef SYNTHESIS
  // Channel decimation and integration in range while a stream runs
  a_nf_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_r |-> (nf_r >= NF_W'(1)) && (nf_r <= NF_W'(MAX_NF)));

  a_nt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_r |-> (nt_r >= NT_W'(1)) && (nt_r <= NT_W'(MAX_NT)));

  // A group index never wraps inside a frame
  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !i_sof |-> (group_r != '0) || (group_beat_r != '0));

  // A group is written back before the next frame reads it again
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_valid_r |-> !(read_valid_r && (read_info_r.group == group_info_r.group)) &&
      !(old_valid_r && (old_info_r.group == group_info_r.group)) &&
      !(write_valid_r && (write_addr_r == group_info_r.group)));

  // The walk and the accumulation never share the read port
  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_active_r && acc_read));

  // A walk ends before the next one starts
  a_walk_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> !walk_active_r || (walk_group_r == walk_last_r));

  // The walk reads a group only after its last write of the sample
  a_walk_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active_r |-> !(read_valid_r && (read_info_r.group == walk_group_r)) &&
      !(old_valid_r && (old_info_r.group == walk_group_r)) &&
      !(write_valid_r && (write_addr_r == walk_group_r)));

  // A frame has at least 4 groups, which the walk's read timing needs
  a_walk_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> group_info_r.group >= ACC_ADDR_W'(3));

  // Output only from a running stream
  a_output_running :
  assert property (@(posedge clk) disable iff (!rst_n) pow_valid_r |-> $past(running));

  // A held restart waits at most for one walk over every group and the
  // pipeline ahead of it
  int unsigned hold_clocks_r;

  always_ff @(posedge clk) begin
    if (!rst_n || !restart_wait_r) begin
      hold_clocks_r <= 0;
    end else begin
      hold_clocks_r <= hold_clocks_r + 1;
    end
  end

  a_restart_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_clocks_r <= ACC_DEPTH + 8);
`endif

endmodule
