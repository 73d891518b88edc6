// Dedispersion window write with SK zeroing

module cor_dedisp_sk
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beats from the fetch, in the clock of their flag lookup request
    input logic i_wr_en,
    input logic i_wr_half,
    input logic [WIN_BANK_W-1:0] i_wr_bank,
    input logic [WIN_DEPTH_W-1:0] i_wr_addr,
    input logic [FFT_LANES-1:0] i_wr_lane_en,
    input logic [GROUP_W-1:0] i_wr_group,
    input logic [AXI_DATA_W-1:0] i_wr_data,

    // Flags of the beat's channel word and SK window
    input logic [SK_WORD_CHANNELS-1:0] i_sk_flags,

    // Window buffer writes
    output logic o_win_wr_en,
    output logic o_win_wr_half,
    output logic [WIN_BANK_W-1:0] o_win_wr_bank,
    output logic [WIN_DEPTH_W-1:0] o_win_wr_addr,
    output logic [FFT_LANES-1:0] o_win_wr_lane_en,
    output logic [AXI_DATA_W-1:0] o_win_wr_data
);

  localparam int LANE_BITS = AXI_DATA_W / FFT_LANES;

  typedef struct packed {
    logic half;
    logic [WIN_BANK_W-1:0] bank;
    logic [WIN_DEPTH_W-1:0] addr;
    logic [FFT_LANES-1:0] lane_en;
    logic [GROUP_W-1:0] group;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  logic [SK_LOOKUP_LATENCY-1:0] valid_r;
  beat_t beat_r[SK_LOOKUP_LATENCY];
  beat_t beat_out;

  // Hold each beat until its flags return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SK_LOOKUP_LATENCY-2:0], i_wr_en};
    end
  end

  always_ff @(posedge clk) begin
    beat_r[0] <= '{
        half: i_wr_half,
        bank: i_wr_bank,
        addr: i_wr_addr,
        lane_en: i_wr_lane_en,
        group: i_wr_group,
        data: i_wr_data
    };
    for (int s = 1; s < SK_LOOKUP_LATENCY; s++) begin
      beat_r[s] <= beat_r[s-1];
    end
  end

  assign beat_out = beat_r[SK_LOOKUP_LATENCY-1];

  // Zero the samples of flagged channels
  always_comb begin
    for (int l = 0; l < FFT_LANES; l++) begin
      logic [BLOCK_CHAN_W-1:0] chan;
      chan = {beat_out.group, 2'(l)};
      o_win_wr_data[l*LANE_BITS+:LANE_BITS] = i_sk_flags[chan] ? '0 :
          beat_out.data[l*LANE_BITS+:LANE_BITS];
    end
  end

  assign o_win_wr_en = valid_r[SK_LOOKUP_LATENCY-1];
  assign o_win_wr_half = beat_out.half;
  assign o_win_wr_bank = beat_out.bank;
  assign o_win_wr_addr = beat_out.addr;
  assign o_win_wr_lane_en = beat_out.lane_en;

`ifndef SYNTHESIS
  // Flags are known whenever a beat is written
  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) o_win_wr_en |-> !$isunknown(i_sk_flags));
`endif

endmodule
