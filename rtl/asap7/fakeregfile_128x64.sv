// ASAP7 fakeregfile_128x64 simulation model

module fakeregfile_128x64 (
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  logic [63:0] mem_r[128];

  // Write the unmasked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

`ifdef COR_MACRO_RANDOM_START
  // Start from random contents, as the macro powers up, for netlist runs in
  // which the arrays would otherwise start unknown
  initial begin
    for (int word = 0; word < 128; word++) begin
      mem_r[word] = 64'({$urandom, $urandom});
    end
    rdata_out = 64'({$urandom, $urandom});
  end
`endif

endmodule
