// Top-level reset test

module tb_top_reset;

  tb_top tb ();

endmodule
