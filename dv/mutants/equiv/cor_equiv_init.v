// Initial state flag

module cor_equiv_init (
    output o_init
);

  assign o_init = $initstate;

endmodule
