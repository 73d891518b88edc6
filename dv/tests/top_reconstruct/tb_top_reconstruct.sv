// Top-level reconstruct test

module tb_top_reconstruct;

  tb_top tb ();

endmodule
