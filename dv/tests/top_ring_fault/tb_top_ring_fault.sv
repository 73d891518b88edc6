// Top-level ring fault test

module tb_top_ring_fault;

  tb_top tb ();

endmodule
