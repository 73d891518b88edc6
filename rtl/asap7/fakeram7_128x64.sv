// ASAP7 fakeram7_128x64 simulation model

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_r[128];

  // A write leaves rd_out holding the last word read
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

`ifdef COR_MACRO_RANDOM_START
  // Start from random contents, as the macro powers up, for netlist runs in
  // which the arrays would otherwise start unknown
  initial begin
    for (int word = 0; word < 128; word++) begin
      mem_r[word] = 64'({$urandom, $urandom});
    end
    rd_out = 64'({$urandom, $urandom});
  end
`endif

endmodule
