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

  cor_tb_history_watch u_history (
      .clk(tb.clk),
      .rst_n(tb.rst_n),
      .i_awvalid(tb.awvalid),
      .i_awready(tb.awready),
      .i_awid(tb.awid),
      .i_awaddr(tb.awaddr),
      .i_awlen(tb.awlen),
      .i_bvalid(tb.bvalid),
      .i_bready(tb.bready),
      .i_bid(tb.bid),
      .i_arvalid(tb.arvalid),
      .i_arready(tb.arready),
      .i_arid(tb.arid),
      .i_araddr(tb.araddr),
      .i_arlen(tb.arlen)
  );

  cor_tb_dump_watch u_dump_watch (
      .clk(tb.clk),
      .rst_n(tb.rst_n),
      .i_tvalid(tb.dump_tvalid),
      .i_tready(tb.dump_tready),
      .i_tlast(tb.dump_tlast),
      .i_theader(tb.dump_tuser[0]),
      .i_tid(tb.dump_tid),
      .i_arvalid(tb.arvalid),
      .i_arready(tb.arready),
      .i_arid(tb.arid),
      .i_arlen(tb.arlen),
      .i_rvalid(tb.rvalid),
      .i_rready(tb.rready),
      .i_rid(tb.rid),
      .i_rlast(tb.rlast)
  );

  // The sifter's event buffer is internal, so its level is read by reference
  cor_tb_level_watch #(
      .NAME("sifter_event"),
      .DEPTH(cor_sifter_pkg::EVENT_FIFO_DEPTH)
  ) u_event_watch (
      .clk(tb.clk),
      .rst_n(tb.rst_n),
      .i_level(32'(tb.dut.u_sifter.event_level))
  );

endmodule
