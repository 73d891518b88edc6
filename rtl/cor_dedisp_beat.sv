// Dedispersion fetched beat placement

module cor_dedisp_beat
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read data and the place of its burst
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_err,
    input cor_dedisp_read_t i_read,
    input logic [RUN_W-2:0] i_beat_count,
    input logic [BLOCK_CHAN_W:0] i_nchan,
    input logic [SK_WORD_W-1:0] i_cblock,
    input logic [INST_W-1:0] i_inst,
    input logic [BLOCK_W-1:0] i_block,
    input logic [1:0] i_sk_code,
    input logic [BLOCK_CHANS-1:0][REL_TILE_W-1:0] i_tile_lo,
    input logic [BLOCK_CHANS-1:0][REL_TILE_W-1:0] i_tile_hi,

    // Window buffer writes
    output logic o_win_wr_en,
    output logic o_win_wr_half,
    output logic [WIN_BANK_W-1:0] o_win_wr_bank,
    output logic [WIN_DEPTH_W-1:0] o_win_wr_addr,
    output logic [FFT_LANES-1:0] o_win_wr_lane_en,
    output logic [GROUP_W-1:0] o_win_wr_group,
    output logic [AXI_DATA_W-1:0] o_win_wr_data,

    // Flag lookup for each beat
    output logic o_sk_req_valid,
    output cor_sk_req_t o_sk_req
);

  logic [UNIT_W-1:0] beat_unit;
  logic [FFT_LANES-1:0] beat_lane_en;
  logic [GROUP_W-1:0] beat_group;
  logic [RUN_W-1:0] beat_pos;
  logic beat_wide;
  logic [REL_TILE_W-1:0] beat_tile;
  logic [BLOCK_W+3:0] beat_stream_tile;

  // Place the beat in its tile and channel group
  assign beat_pos = RUN_W'(i_read.group) + RUN_W'(i_beat_count);
  assign beat_wide = (i_nchan == (BLOCK_CHAN_W + 1)'(BLOCK_CHANS));
  assign beat_group = beat_wide ? beat_pos[GROUP_W-1:0] : {1'b0, beat_pos[GROUP_W-2:0]};
  assign beat_tile = i_read.tile + (beat_wide ? REL_TILE_W'(beat_pos[RUN_W-1:3]) :
      REL_TILE_W'(beat_pos[RUN_W-1:2]));
  assign beat_unit = UNIT_W'({i_block[1:0], 4'd0} + beat_tile);
  assign beat_stream_tile = {i_block, 4'd0} + (BLOCK_W + 4)'(beat_tile);

  // Write each beat into its unit of every channel whose window holds the tile
  always_comb begin
    for (int l = 0; l < FFT_LANES; l++) begin
      logic [BLOCK_CHAN_W-1:0] chan;
      chan = {beat_group, 2'(l)};
      beat_lane_en[l] = (beat_tile >= i_tile_lo[chan]) && (beat_tile <= i_tile_hi[chan]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_win_wr_en <= 1'b0;
      o_sk_req_valid <= 1'b0;
    end else begin
      o_win_wr_en <= i_rd_data_valid && !i_rd_err;
      o_sk_req_valid <= i_rd_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    o_win_wr_half <= i_read.half;
    o_win_wr_bank <= beat_unit[WIN_BANK_W-1:0];
    o_win_wr_addr <= {beat_group, beat_unit[UNIT_W-1:WIN_BANK_W]};
    o_win_wr_group <= beat_group;
    o_win_wr_data <= i_rd_data;
    o_win_wr_lane_en <= beat_lane_en;
  end

  // Look up the flags of the beat's tile, which lies in one SK window of
  // 16 << sk_code tiles
  always_ff @(posedge clk) begin
    o_sk_req.inst   <= i_inst;
    o_sk_req.window <= SK_WINDOW_W'(beat_stream_tile >> (4 + 32'(i_sk_code)));
    o_sk_req.word   <= i_cblock;
  end

`ifndef SYNTHESIS
  // A beat never runs past the largest burst
  a_beat_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_rd_data_valid |-> 32'(beat_pos) < RUN_BEATS);
`endif

endmodule
