// Top-level output drops test

module tb_top_output_drops;

  tb_top tb ();

endmodule
