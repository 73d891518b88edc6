// Boxcar record cover points

module cor_cover_record (
    input logic clk,
    input logic rst_n,
    input logic i_read_split,
    input logic i_prefetch_wait
);

  // Record read split at 4 KB and a prefetch behind a write response
  cover_record_read_split :
  cover property (@(posedge clk) disable iff (!rst_n) i_read_split);
  cover_prefetch_wait :
  cover property (@(posedge clk) disable iff (!rst_n) i_prefetch_wait);

endmodule
