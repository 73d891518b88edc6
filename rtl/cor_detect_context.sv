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

    // Instance control, of the configuration only N_t and N_f are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cor_inst_state_e i_state,
    input logic i_restart,

    output logic o_pow_valid,
    output cor_pow_beat_t o_pow,
    output logic o_excise_event,
    output logic [FRAME_W-1:0] o_start_frame
);

  // Fields that travel with a beat and then with its group
  typedef struct packed {
    logic [ACC_ADDR_W-1:0] group;
    logic first_frame;
    logic emit;
    logic excise;
    logic [TIME_W-1:0] sample;
    logic eos;
  } group_info_t;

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
  logic pending_r;
  logic pending_excise_r;
  logic [TIME_W-1:0] pending_sample_r;
  logic [GROUP_BEAT_W-1:0] group_beat_r;
  logic [ACC_ADDR_W-1:0] group_r;
  logic [NT_W-1:0] frame_index;
  logic pending;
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
  logic read_valid_r;
  group_sum_t read_sum_r;
  group_info_t read_info_r;
  acc_word_t ram_rd_data;
  logic old_valid_r;
  acc_word_t old_r;
  group_sum_t old_sum_r;
  group_info_t old_info_r;
  logic write_valid_r;
  logic [ACC_ADDR_W-1:0] write_addr_r;
  acc_word_t write_data_r;
  logic pow_valid_r;
  cor_pow_beat_t pow_r;

  // Start, stop and restart
  assign running = (i_state == INST_RUNNING);
  assign epoch_change = active_r && (i_epoch != epoch_r);
  assign start = i_valid && i_sof && running && !i_restart && (armed_r || epoch_change);
  // A stream that ends at an epoch change still finishes the groups in flight
  assign kill = !running || i_restart;
  assign take = i_valid && running && !i_restart &&
      (i_sof ? (start || active_r) : (active_r && in_frame_r));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      active_r <= 1'b0;
      in_frame_r <= 1'b0;
    end else begin
      if (!running) begin
        armed_r  <= 1'b0;
        active_r <= 1'b0;
      end else if (i_restart) begin
        armed_r  <= 1'b1;
        active_r <= 1'b0;
      end else if (start) begin
        armed_r  <= 1'b0;
        active_r <= 1'b1;
      end

      if (kill) begin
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

  // Position of this beat, a new stream starting from zero
  assign frame_index = start ? '0 : frame_index_r;
  assign pending = start ? 1'b0 : pending_r;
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
      pending_r <= 1'b0;
      pending_excise_r <= 1'b0;
      pending_sample_r <= '0;
      group_beat_r <= '0;
      group_r <= '0;
    end else begin
      if (start) begin
        frame_index_r <= '0;
        sample_r <= '0;
        excise_r <= 1'b0;
        pending_r <= 1'b0;
      end

      if (take && i_eof) begin
        if (last_frame) begin
          frame_index_r <= '0;
          sample_r <= sample_r + TIME_W'(1);
          excise_r <= 1'b0;
          pending_r <= 1'b1;
          pending_excise_r <= excise_now;
          pending_sample_r <= sample_r;
        end else begin
          frame_index_r <= frame_index + NT_W'(1);
          excise_r <= excise_now;
          pending_r <= 1'b0;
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
      part_info_r.emit <= pending && (frame_index == '0);
      part_info_r.excise <= pending_excise_r;
      part_info_r.sample <= pending_sample_r;
      part_info_r.eos <= i_eof;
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

  // Read the group's running sum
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
    read_sum_r  <= group_sum_r;
    read_info_r <= group_info_r;
  end

  cor_ram_1r1w #(
      .DEPTH(ACC_DEPTH),
      .WIDTH(ACC_WORD_W)
  ) u_acc (
      .clk(clk),
      .i_wr_en(write_valid_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(write_data_r),
      .i_rd_en(group_valid_r),
      .i_rd_addr(group_info_r.group),
      .o_rd_data(ram_rd_data)
  );

  // Register the memory output
  always_ff @(posedge clk) begin
    old_r <= ram_rd_data;
    old_sum_r <= read_sum_r;
    old_info_r <= read_info_r;
  end

  // Add the frame, saturating, and emit the finished sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_r <= 1'b0;
      pow_valid_r   <= 1'b0;
    end else begin
      write_valid_r <= old_valid_r && !kill;
      pow_valid_r   <= old_valid_r && old_info_r.emit && !kill;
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
    pow_r.power <= old_r;
    pow_r.chan <= CHAN_W'(old_info_r.group) << 2;
    pow_r.sample <= old_info_r.sample;
    pow_r.sos <= (old_info_r.group == '0);
    pow_r.eos <= old_info_r.eos;
    pow_r.excise <= old_info_r.excise;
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

  // Output only from a running stream
  a_output_running :
  assert property (@(posedge clk) disable iff (!rst_n) pow_valid_r |-> $past(running));
`endif

endmodule
