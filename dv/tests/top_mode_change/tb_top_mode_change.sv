// Top-level mode change test

module tb_top_mode_change;

  tb_top tb ();

endmodule
