// Top-level smoke test

module tb_top_smoke;

  tb_top tb ();

endmodule
