// Reorder from bit-reversed to natural channel order

module cor_fft_reorder
  import cor_pkg::*;
  import cor_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input logic i_sof,
    input logic [POS_W-1:0] i_pos,
    input fft_word_t i_data,
    input logic [LOG2N_W-1:0] i_log2n,
    input logic i_radix3,
    output logic o_done,
    output logic o_done_buf,
    output logic o_done_sat,
    output logic o_valid,
    output logic o_sof,
    output logic o_eof,
    output logic o_buf,
    output fft_samples_t o_samples
);

  localparam int QUARTERS = 4;
  localparam int BANKS = QUARTERS * FFT_LANES;
  localparam int REGION_DEPTH = MAX_CHANNELS / BANKS;
  localparam int DEPTH = 2 * REGION_DEPTH;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int REGION_W = ADDR_W - 1;
  localparam int CELL_W = NUM_POL * IQ18_W;
  localparam int PIPE = 4;
  localparam int PICK_SUB[3][4] = '{'{0, 1, 2, 0}, '{1, 2, 0, 1}, '{2, 0, 1, 2}};
  localparam int PICK_LANE[3][4] = '{'{0, 0, 0, 1}, '{1, 1, 2, 2}, '{2, 3, 3, 3}};

  typedef cor_iq18_t [NUM_POL-1:0] cell_t;
  typedef cell_t [FFT_LANES-1:0] lanes_t;

  logic [LOG2N_W-1:0] region_log2;
  logic [POS_W-1:0] last_pos;
  logic [POS_W-1:0] last_beat;
  logic [REGION_W-1:0] region_mask;

  logic [SUB_W-1:0] sub_r;
  logic write_buf_r;
  logic sat_acc_r;
  logic sub_last;
  logic frame_last;
  logic [1:0] write_quarter;
  logic [ADDR_W-1:0] write_addr;

  logic read_r;
  logic read_buf_r;
  logic [POS_W-1:0] read_count_r;
  logic [POS_W-1:0] read_group_r;
  logic [1:0] read_phase_r;
  logic [POS_W-1:0] read_index;
  logic [1:0] read_lane;
  logic [ADDR_W-1:0] read_addr;
  logic read_eof;

  logic [PIPE-2:0] deep_mask;
  logic [PIPE-1:0] pipe_valid_r;
  logic [PIPE-1:0] pipe_sof_r;
  logic [PIPE-1:0] pipe_eof_r;
  logic [PIPE-1:0] pipe_buf_r;
  logic [PIPE-1:0][1:0] pipe_phase_r;
  logic [1:0] lane_select_r;

  logic [BANKS-1:0][CELL_W-1:0] bank_data;
  lanes_t read_lanes;
  lanes_t [1:0] stage_r;
  lanes_t [2:0] hold_r;
  lanes_t emit;

  // Derive the sizes of the current mode
  assign region_log2 = i_log2n - LOG2N_W'(4);
  assign region_mask = REGION_W'((1 << region_log2) - 1);
  assign last_pos = POS_W'((1 << (i_log2n - LOG2N_W'(2))) - 1);
  assign last_beat = i_radix3 ? POS_W'(3 * (32'(last_pos) + 1) - 1) : last_pos;

  // Write beat [q|m] lane l to bank (q, l) at row (sub, m). The two halves of
  // each bank alternate between frames, so a frame is read while the next fills.
  assign write_quarter = 2'(i_pos >> region_log2);
  assign write_addr = {
    write_buf_r, REGION_W'((REGION_W'(sub_r) << region_log2) | (REGION_W'(i_pos) & region_mask))
  };
  assign sub_last = i_valid && (i_pos == last_pos);
  assign frame_last = sub_last && (!i_radix3 || sub_r == 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sub_r <= '0;
      write_buf_r <= 1'b0;
      sat_acc_r <= 1'b0;
    end else begin
      if (frame_last) begin
        sub_r <= '0;
        write_buf_r <= !write_buf_r;
        sat_acc_r <= 1'b0;
      end else begin
        if (sub_last) begin
          sub_r <= sub_r + 1'b1;
        end
        sat_acc_r <= sat_acc_r | (i_valid && i_data.sat);
      end
    end
  end

  assign o_done = frame_last;
  assign o_done_buf = write_buf_r;
  assign o_done_sat = sat_acc_r | i_data.sat;

  // Read lane rev(j top) of row rev(j low) from all quarters for output beat j
  assign read_index = i_radix3 ? read_group_r : read_count_r;
  assign read_lane = 2'(reverse_bits(8'(read_index >> region_log2), 4'd2));
  assign read_addr = {
    read_buf_r,
    REGION_W'((REGION_W'(read_phase_r) << region_log2) | REGION_W'(reverse_bits(
        8'(read_index) & 8'(region_mask), region_log2
    )))
  };
  assign read_eof = read_count_r == last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_r <= 1'b0;
      read_buf_r <= 1'b0;
      read_count_r <= '0;
      read_group_r <= '0;
      read_phase_r <= '0;
    end else if (frame_last) begin
      read_r <= 1'b1;
      read_buf_r <= write_buf_r;
      read_count_r <= '0;
      read_group_r <= '0;
      read_phase_r <= '0;
    end else if (read_r) begin
      read_r <= !read_eof;
      read_count_r <= read_count_r + 1'b1;
      if (!i_radix3 || read_phase_r == 2'd2) begin
        read_phase_r <= '0;
        read_group_r <= read_group_r + 1'b1;
      end else begin
        read_phase_r <= read_phase_r + 1'b1;
      end
    end
  end

  // Place the banks
  for (genvar quarter = 0; quarter < QUARTERS; quarter++) begin : g_quarter
    for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_lane
      cor_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(CELL_W)
      ) u_bank (
          .clk(clk),
          .i_wr_en(i_valid && write_quarter == 2'(quarter)),
          .i_wr_addr(write_addr),
          .i_wr_data({i_data.smp[1][lane], i_data.smp[0][lane]}),
          .i_rd_en(read_r && read_lane == 2'(lane)),
          .i_rd_addr(read_addr),
          .o_rd_data(bank_data[quarter*FFT_LANES+lane])
      );
    end
  end

  // Delay the read tags. Only the radix-3 path uses the deeper taps, so they
  // are cleared otherwise and hold no stale frame end after a size change.
  assign deep_mask = {(PIPE - 1) {i_radix3}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_r <= '0;
      pipe_sof_r   <= '0;
      pipe_eof_r   <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE-2:0] & deep_mask, read_r};
      pipe_sof_r   <= {pipe_sof_r[PIPE-2:0] & deep_mask, read_r && read_count_r == '0};
      pipe_eof_r   <= {pipe_eof_r[PIPE-2:0] & deep_mask, read_r && read_eof};
    end
  end

  always_ff @(posedge clk) begin
    pipe_buf_r <= {pipe_buf_r[PIPE-2:0], read_buf_r};
    pipe_phase_r <= {pipe_phase_r[PIPE-2:0], read_phase_r};
    lane_select_r <= read_lane;
  end

  // Take output lane r from quarter rev(r)
  always_comb begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      int quarter;
      quarter = ((lane & 1) << 1) | (lane >> 1);
      read_lanes[lane] = bank_data[quarter*FFT_LANES+int'(lane_select_r)];
    end
  end

  // Gather the three sub-transforms of a group, then interleave channels
  always_ff @(posedge clk) begin
    if (pipe_phase_r[0] != 2'd2) begin
      stage_r[pipe_phase_r[0][0]] <= read_lanes;
    end else begin
      hold_r <= {read_lanes, stage_r[1], stage_r[0]};
    end
  end

  always_comb begin
    emit = '0;
    for (int phase = 0; phase < 3; phase++) begin
      if (pipe_phase_r[3] == 2'(phase)) begin
        for (int lane = 0; lane < FFT_LANES; lane++) begin
          emit[lane] = hold_r[PICK_SUB[phase][lane]][PICK_LANE[phase][lane]];
        end
      end
    end
  end

  // Register the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
      o_sof   <= 1'b0;
      o_eof   <= 1'b0;
    end else if (i_radix3) begin
      o_valid <= pipe_valid_r[3];
      o_sof   <= pipe_sof_r[3];
      o_eof   <= pipe_eof_r[3];
    end else begin
      o_valid <= pipe_valid_r[0];
      o_sof   <= pipe_sof_r[0];
      o_eof   <= pipe_eof_r[0];
    end
  end

  always_ff @(posedge clk) begin
    lanes_t chosen;
    chosen = i_radix3 ? emit : read_lanes;
    o_buf <= i_radix3 ? pipe_buf_r[3] : pipe_buf_r[0];
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        o_samples[pol][lane] <= chosen[lane][pol];
      end
    end
  end

`ifndef SYNTHESIS
  // Finish reading a frame before the next one is complete
  a_read_done :
  assert property (@(posedge clk) disable iff (!rst_n) frame_last |-> !read_r || read_eof);

  // Require whole sub-transforms starting at position 0
  a_sub_start :
  assert property (@(posedge clk) disable iff (!rst_n) i_sof |-> i_valid && i_pos == '0);

  a_sub_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_valid && i_pos != last_pos |=> i_valid);
`endif

endmodule
