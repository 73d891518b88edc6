// Top-level ring test

module tb_top_ring;

  tb_top tb ();

endmodule
