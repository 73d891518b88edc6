// Ingest cover points

module cor_cover_ingest
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_accept,
    input logic i_started,
    input cor_mode_e i_mode,
    input logic i_switch,
    input cor_mode_e i_switch_mode,
    input logic i_switch_now,
    input logic i_gap,
    input logic i_row_start,
    input logic i_onepol_event
);

  // Channel counts
  covergroup cg_mode with function sample (cor_mode_e mode);
    cp_mode: coverpoint mode {
      bins channels_256 = {MODE_256};
      bins channels_512 = {MODE_512};
      bins channels_768 = {MODE_768};
      bins channels_1024 = {MODE_1024};
      bins channels_1536 = {MODE_1536};
      bins channels_2048 = {MODE_2048};
      bins channels_3072 = {MODE_3072};
      bins channels_4096 = {MODE_4096};
    }
  endgroup

  cg_mode mode_cg = new();

  always_ff @(posedge clk) begin
    if (rst_n && i_accept) begin
      mode_cg.sample(i_mode);
    end
  end

  // Mode changes
  cover_mode_4096_to_768 :
  cover property (@(posedge clk) disable iff (!rst_n)
      i_switch && (i_mode == MODE_4096) && (i_switch_mode == MODE_768));
  cover_mode_768_to_4096 :
  cover property (@(posedge clk) disable iff (!rst_n)
      i_switch && (i_mode == MODE_768) && (i_switch_mode == MODE_4096));
  cover_mode_before_first_sample :
  cover property (@(posedge clk) disable iff (!rst_n) i_switch_now && !i_started);

  // Gaps and one-polarization beats
  cover_gap_hop_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) i_gap && i_row_start);
  cover_gap_mid_hop :
  cover property (@(posedge clk) disable iff (!rst_n) i_gap && !i_row_start);
  cover_onepol :
  cover property (@(posedge clk) disable iff (!rst_n) i_onepol_event);

endmodule
