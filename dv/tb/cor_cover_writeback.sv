// Boxcar write-back cover points

module cor_cover_writeback (
    input logic clk,
    input logic rst_n,
    input logic i_write_split
);

  // Record write split at 4 KB
  cover_record_write_split :
  cover property (@(posedge clk) disable iff (!rst_n) i_write_split);

endmodule
