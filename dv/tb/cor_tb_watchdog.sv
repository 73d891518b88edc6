// Cycle watchdog

module cor_tb_watchdog (
    input logic clk
);

  longint unsigned max_cycles;
  longint unsigned cycles;

  initial begin
    cycles = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    $display("watchdog: %0d clocks", max_cycles);
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles == max_cycles) begin
      $error("watchdog: no end after %0d clocks", max_cycles);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

endmodule
