// FIFO unit test

module tb_fifo;

  localparam int NUM_UNITS = 5;

  logic clk = 1'b0;
  logic [NUM_UNITS-1:0] done;
  int errors[NUM_UNITS];
  longint max_cycles;
  longint cycles;

  always #1ns clk = ~clk;

  // Flop FIFOs, one of odd depth
  tb_fifo_unit #(
      .WIDTH(8),
      .DEPTH(5),
      .INDEX(0)
  ) u_flop_odd (
      .clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );

  tb_fifo_unit #(
      .WIDTH(32),
      .DEPTH(16),
      .INDEX(1)
  ) u_flop (
      .clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );

  tb_fifo_unit #(
      .WIDTH(1),
      .DEPTH(1),
      .INDEX(2)
  ) u_flop_single (
      .clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );

  // RAM FIFOs, one of odd depth
  tb_fifo_unit #(
      .WIDTH(72),
      .DEPTH(100),
      .INDEX(3)
  ) u_ram_odd (
      .clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );

  tb_fifo_unit #(
      .WIDTH(40),
      .DEPTH(512),
      .INDEX(4)
  ) u_ram (
      .clk(clk),
      .o_done(done[4]),
      .o_errors(errors[4])
  );

  // Watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > max_cycles) begin
        $error("watchdog: %0d cycles without finishing", max_cycles);
        $display("TEST FAILED watchdog");
        $finish;
      end
    end
  end

  // Collect results
  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", total);
      $display("TEST FAILED %0d mismatches", total);
    end
    $finish;
  end

endmodule
