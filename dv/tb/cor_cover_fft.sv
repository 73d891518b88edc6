// Saturation cover points

module cor_cover_fft
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_SAT_STAGES-1:0] i_sat_stage
);

  // Saturation in each stage
  covergroup cg_sat with function sample (int stage);
    cp_stage: coverpoint stage {bins stage[] = {[0 : NUM_SAT_STAGES - 1]};}
  endgroup

  cg_sat sat_cg = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int stage = 0; stage < NUM_SAT_STAGES; stage++) begin
        if (i_sat_stage[stage]) begin
          sat_cg.sample(stage);
        end
      end
    end
  end

endmodule
