// FFT output probe

module cor_tb_fft_probe
  import cor_pkg::*;
  import cor_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input cor_lane_beat_t i_beat
);

  int probe_fd;
  longint unsigned beats;

  // Copy each part into a plain integer before printing, because one simulator printed
  // fields of an indexed packed struct element with the wrong width and sign
  cor_iq18_t x_sample;
  cor_iq18_t y_sample;
  int x_i;
  int x_q;
  int y_i;
  int y_q;

  // Open the record only for tests that ask for it with +fft_probe
  initial begin
    beats = 0;
    probe_fd = 0;
    if ($test$plusargs("fft_probe")) begin
      probe_fd = $fopen({plusarg_outdir(), "/fft.txt"}, "w");
      if (probe_fd == 0) $error("probe: cannot open fft.txt");
    end
  end

  // Record every beat as frame, sof, eof and the 18-bit values in decimal
  always @(posedge clk) begin
    if (rst_n && i_valid && probe_fd != 0) begin
      beats++;
      $fwrite(probe_fd, "%0d %0d %0d", i_beat.frame, i_beat.sof, i_beat.eof);
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        x_sample = i_beat.x[lane];
        y_sample = i_beat.y[lane];
        x_i = x_sample.i;
        x_q = x_sample.q;
        y_i = y_sample.i;
        y_q = y_sample.q;
        $fwrite(probe_fd, " %0d %0d %0d %0d", x_i, x_q, y_i, y_q);
      end
      $fwrite(probe_fd, "\n");
      if (i_beat.eof) $fflush(probe_fd);
    end
  end

endmodule
