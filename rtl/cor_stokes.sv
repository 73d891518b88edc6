// Stokes output unit

module cor_stokes
  import cor_pkg::*;
  import cor_stokes_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Finished channel sums of each detector context
    input cor_stokes_in_t i_sums[NUM_INST],

    // Stokes output stream
    output logic o_stokes_tvalid,
    input logic i_stokes_tready,
    output logic [STOKES_TDATA_W-1:0] o_stokes_tdata,
    output logic o_stokes_tlast,
    output logic [STOKES_TID_W-1:0] o_stokes_tid,
    output logic [STOKES_TUSER_W-1:0] o_stokes_tuser,

    // Counter events of each instance
    output logic [SAT_COUNT_W-1:0] o_sat_count[NUM_INST],
    output logic [NUM_INST-1:0] o_trunc_event,
    output logic [NUM_INST-1:0] o_drop_event
);

  logic [NUM_INST-1:0] beat_valid;
  cor_stokes_beat_t beat[NUM_INST];
  logic [NUM_INST-1:0] close;
  cor_stokes_close_t close_flags[NUM_INST];

  // Scale and pack each context
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_pack
    cor_stokes_pack u_pack (
        .clk(clk),
        .rst_n(rst_n),
        .i_sums(i_sums[inst]),
        .o_beat_valid(beat_valid[inst]),
        .o_beat(beat[inst]),
        .o_close(close[inst]),
        .o_close_flags(close_flags[inst]),
        .o_sat_count(o_sat_count[inst])
    );
  end

  // Merge the contexts onto the stream
  cor_stokes_merge u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .i_beat_valid(beat_valid),
      .i_beat(beat),
      .i_close(close),
      .i_close_flags(close_flags),
      .o_stokes_tvalid(o_stokes_tvalid),
      .i_stokes_tready(i_stokes_tready),
      .o_stokes_tdata(o_stokes_tdata),
      .o_stokes_tlast(o_stokes_tlast),
      .o_stokes_tid(o_stokes_tid),
      .o_stokes_tuser(o_stokes_tuser),
      .o_trunc_event(o_trunc_event),
      .o_drop_event(o_drop_event)
  );

`ifndef SYNTHESIS
  localparam int STREAMS = 2 ** STREAM_W;

  cor_stokes_tuser_t user;
  logic accept;
  logic [NUM_INST-1:0] packet_open_r;
  logic [NUM_INST-1:0] sent_any_r;
  logic [STREAM_W-1:0] sent_stream_r[NUM_INST];
  logic [TIME_W-1:0] sent_sample_r[NUM_INST];
  logic [CHAN_CNT_W-1:0] packet_beats_r[NUM_INST];
  logic [CHAN_CNT_W-1:0] expected_beats;
  logic [CHAN_CNT_W-1:0] truncated_bound;

  // Channels of the whole samples and of the cut sample of each stream. A
  // cut ends its stream, and the channel count of an instance changes only
  // at a restart. Samples are told apart by stream count, so a packet that
  // waits in the unit across 256 restarts of its instance would be checked
  // against the newer stream.
  logic [NUM_INST-1:0] input_open_r;
  logic [NUM_INST-1:0] input_known_r;
  logic [NUM_INST-1:0] input_cut_r;
  logic [STREAM_W-1:0] input_stream_r[NUM_INST];
  logic [TIME_W-1:0] input_sample_r[NUM_INST];
  logic [CHAN_CNT_W-1:0] input_channels_r[NUM_INST];
  logic [STREAMS-1:0] stream_whole_r[NUM_INST];
  logic [CHAN_CNT_W-1:0] stream_channels_r[NUM_INST][STREAMS];
  logic [STREAMS-1:0] stream_cut_r[NUM_INST];
  logic [TIME_W-1:0] cut_sample_r[NUM_INST][STREAMS];
  logic [CHAN_CNT_W-1:0] cut_channels_r[NUM_INST][STREAMS];

  assign user = o_stokes_tuser;
  assign accept = o_stokes_tvalid && i_stokes_tready;
  assign expected_beats = stream_channels_r[o_stokes_tid][sent_stream_r[o_stokes_tid]] >> BEAT_SLOT_W;

  // Bound a truncated packet by its own sample: the beats formed before a
  // cut and the closing beat, or C/8 beats of a whole sample
  always_comb begin
    logic [STREAM_W-1:0] stream;
    stream = sent_stream_r[o_stokes_tid];
    truncated_bound = '0;
    if (stream_cut_r[o_stokes_tid][stream] &&
        cut_sample_r[o_stokes_tid][stream] == sent_sample_r[o_stokes_tid]) begin
      truncated_bound = (cut_channels_r[o_stokes_tid][stream] >> BEAT_SLOT_W) + 1'b1;
    end else if (stream_whole_r[o_stokes_tid][stream]) begin
      truncated_bound = expected_beats;
    end
  end

  // Count the channels presented per sample. A stream starts with the first
  // sample after a reset or a cut, or with a new stream count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_open_r  <= '0;
      input_known_r <= '0;
      input_cut_r   <= '0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        input_channels_r[inst] <= '0;
        stream_whole_r[inst] <= '0;
        stream_cut_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_sums[inst].first) begin
          if (!input_known_r[inst] || input_cut_r[inst] || (i_sums[inst].stream != input_stream_r[inst])) begin
            stream_whole_r[inst][i_sums[inst].stream] <= 1'b0;
            stream_cut_r[inst][i_sums[inst].stream]   <= 1'b0;
          end
          input_open_r[inst] <= 1'b1;
          input_known_r[inst] <= 1'b1;
          input_cut_r[inst] <= 1'b0;
          input_stream_r[inst] <= i_sums[inst].stream;
          input_sample_r[inst] <= i_sums[inst].sample;
          input_channels_r[inst] <= CHAN_CNT_W'(i_sums[inst].count);
        end else if (input_open_r[inst]) begin
          input_channels_r[inst] <= input_channels_r[inst] + CHAN_CNT_W'(i_sums[inst].count);
          if (i_sums[inst].last) begin
            stream_whole_r[inst][input_stream_r[inst]] <= 1'b1;
            stream_channels_r[inst][input_stream_r[inst]] <=
                input_channels_r[inst] + CHAN_CNT_W'(i_sums[inst].count);
          end
          if (i_sums[inst].cut) begin
            stream_cut_r[inst][input_stream_r[inst]]   <= 1'b1;
            cut_sample_r[inst][input_stream_r[inst]]   <= input_sample_r[inst];
            cut_channels_r[inst][input_stream_r[inst]] <= input_channels_r[inst];
          end
        end
        if (i_sums[inst].last || i_sums[inst].cut) begin
          input_open_r[inst] <= 1'b0;
        end
        if (i_sums[inst].cut) begin
          input_cut_r[inst] <= 1'b1;
        end
      end
    end
  end

  // Track open packets, their length and the last sample sent of each instance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open_r <= '0;
      sent_any_r <= '0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        packet_beats_r[inst] <= '0;
      end
    end else if (accept) begin
      packet_beats_r[o_stokes_tid] <= user.first ? CHAN_CNT_W'(1) : packet_beats_r[o_stokes_tid] + 1'b1;
      if (user.first) begin
        packet_open_r[o_stokes_tid] <= 1'b1;
        sent_any_r[o_stokes_tid] <= 1'b1;
        sent_stream_r[o_stokes_tid] <= user.stream;
        sent_sample_r[o_stokes_tid] <= user.sample;
      end
      if (o_stokes_tlast) begin
        packet_open_r[o_stokes_tid] <= 1'b0;
      end
    end
  end

  // One tlast per packet
  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) accept && user.first |-> !packet_open_r[o_stokes_tid]);
  a_beat_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !user.first |-> packet_open_r[o_stokes_tid]);

  // Packet length C/8 unless truncated, and never longer
  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && o_stokes_tlast && !user.truncated |-> packet_beats_r[o_stokes_tid] + 1'b1 == expected_beats);
  a_truncated_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && o_stokes_tlast && user.truncated |-> packet_beats_r[o_stokes_tid] + 1'b1 <= truncated_bound);

  // Each instance's packets in sample order
  a_sample_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && user.first && sent_any_r[o_stokes_tid] && user.stream == sent_stream_r[o_stokes_tid]
      |-> user.sample > sent_sample_r[o_stokes_tid]);

  // Fields that belong to one beat only
  a_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n) o_stokes_tvalid |-> !user.zero);
  a_user_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_stokes_tvalid && !user.first |-> user.sample == '0 && user.stream == '0);
  a_user_last_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_stokes_tvalid && !o_stokes_tlast |-> !user.invalid && !user.gap && !user.pfb_sat &&
      !user.fft_sat && !user.stokes_sat && !user.truncated);

  // A stalled beat holds every field of the port
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_stokes_tvalid && !i_stokes_tready |=> o_stokes_tvalid && $stable(
      o_stokes_tdata
  ) && $stable(
      o_stokes_tlast
  ) && $stable(
      o_stokes_tid
  ) && $stable(
      o_stokes_tuser
  ));

  // Nothing sent or counted in reset or in the first clock after it
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !o_stokes_tvalid && o_stokes_tdata == '0 &&
      !o_stokes_tlast && o_stokes_tid == '0 && o_stokes_tuser == '0 && o_trunc_event == '0 &&
      o_drop_event == '0);

  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_sat_checks
    a_sat_quiet_after_reset :
    assert property (@(posedge clk) !rst_n |=> o_sat_count[inst] == '0);
  end
`endif

endmodule
