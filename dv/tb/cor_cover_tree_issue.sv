// Tree issue cover points

module cor_cover_tree_issue (
    input logic clk,
    input logic rst_n,
    input logic i_read_held,
    input logic i_leaf_before_start
);

  // Source read held by an unanswered write of its row
  cover_tree_read_held :
  cover property (@(posedge clk) disable iff (!rst_n) i_read_held);

  // Leaf source B reaching before the stream's first sample
  cover_tree_leaf_before_start :
  cover property (@(posedge clk) disable iff (!rst_n) i_leaf_before_start);

endmodule
