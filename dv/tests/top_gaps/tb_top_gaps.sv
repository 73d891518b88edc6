// Top-level gaps test

module tb_top_gaps;

  tb_top tb ();

endmodule
