// Top-level test harness

module tb_main;

  tb_top tb ();

  // The FFT output is read inside the design because the 18-bit values never reach a port
  cor_tb_fft_probe u_probe (
      .clk(tb.clk),
      .rst_n(tb.rst_n),
      .i_valid(tb.dut.u_fft.o_valid),
      .i_beat(tb.dut.u_fft.o_beat)
  );

endmodule
