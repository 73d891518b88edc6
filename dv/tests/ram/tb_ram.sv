// RAM wrapper unit test

module tb_ram;
  import cor_asap7_pkg::*;

  localparam int NUM_UNITS = 10;

  logic clk = 1'b0;
  logic [NUM_UNITS-1:0] done;
  int errors[NUM_UNITS];
  longint max_cycles;
  longint cycles;

  always #1ns clk = ~clk;

  // Single port: flops, then 256x32, 128x64, 2048x39 and 256x256 macros
  tb_ram_sp_unit #(
      .DEPTH(64),
      .WIDTH(32),
      .INDEX(0)
  ) u_sp_flops (
      .clk(clk),
      .o_done(done[0]),
      .o_errors(errors[0])
  );

  tb_ram_sp_unit #(
      .DEPTH(768),
      .WIDTH(64),
      .INDEX(1)
  ) u_sp_256x32 (
      .clk(clk),
      .o_done(done[1]),
      .o_errors(errors[1])
  );

  tb_ram_sp_unit #(
      .DEPTH(100),
      .WIDTH(72),
      .INDEX(2)
  ) u_sp_128x64 (
      .clk(clk),
      .o_done(done[2]),
      .o_errors(errors[2])
  );

  tb_ram_sp_unit #(
      .DEPTH (4096),
      .WIDTH (39),
      .INDEX (3),
      .CYCLES(40000)
  ) u_sp_2048x39 (
      .clk(clk),
      .o_done(done[3]),
      .o_errors(errors[3])
  );

  tb_ram_sp_unit #(
      .DEPTH(256),
      .WIDTH(256),
      .INDEX(4)
  ) u_sp_256x256 (
      .clk(clk),
      .o_done(done[4]),
      .o_errors(errors[4])
  );

  // One read and one write port: flops, then 128x64, 64x64 and 32x46 register files
  tb_ram_1r1w_unit #(
      .DEPTH(32),
      .WIDTH(16),
      .INDEX(5)
  ) u_rf_flops (
      .clk(clk),
      .o_done(done[5]),
      .o_errors(errors[5])
  );

  tb_ram_1r1w_unit #(
      .DEPTH(300),
      .WIDTH(64),
      .INDEX(6)
  ) u_rf_128x64 (
      .clk(clk),
      .o_done(done[6]),
      .o_errors(errors[6])
  );

  tb_ram_1r1w_unit #(
      .DEPTH (2048),
      .WIDTH (138),
      .INDEX (7),
      .CYCLES(40000)
  ) u_rf_wide (
      .clk(clk),
      .o_done(done[7]),
      .o_errors(errors[7])
  );

  tb_ram_1r1w_unit #(
      .DEPTH(64),
      .WIDTH(128),
      .INDEX(8)
  ) u_rf_64x64 (
      .clk(clk),
      .o_done(done[8]),
      .o_errors(errors[8])
  );

  tb_ram_1r1w_unit #(
      .DEPTH(32),
      .WIDTH(200),
      .INDEX(9)
  ) u_rf_32x46 (
      .clk(clk),
      .o_done(done[9]),
      .o_errors(errors[9])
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

  // Check the macro choice against the least-area tiling worked by hand
  function automatic int check_choices();
    int failures;
    failures = 0;
    if (sp_macro(768, 64) != SP_256X32) failures++;
    if (sp_macro(100, 72) != SP_128X64) failures++;
    if (sp_macro(4096, 39) != SP_2048X39) failures++;
    if (sp_macro(256, 256) != SP_256X256) failures++;
    if (rf_macro(300, 64) != RF_128X64) failures++;
    if (rf_macro(2048, 138) != RF_128X64) failures++;
    if (rf_macro(64, 128) != RF_64X64) failures++;
    if (rf_macro(32, 200) != RF_32X46) failures++;
    return failures;
  endfunction

  // Collect results
  initial begin
    int total;
    int choice_failures;
    choice_failures = check_choices();
    if (choice_failures != 0) begin
      $error("%0d macro choices differ from the expected tiling", choice_failures);
    end
    $display("ram: checking 5 single-port and 5 two-port sizes");
    wait (&done);
    total = choice_failures;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches", total);
    end
    $finish;
  end

  // Refer to one macro of each kind, so the build fails if a size falls back to flops
  initial begin
    #1ns;
    $display("ram: macro rows %0d %0d %0d %0d, register file rows %0d %0d %0d %0d",
             $bits(u_sp_256x32.u_dut.g_macros.g_row[2].g_col[1].u_tile.g_256x32.u_macro.rd_out),
             $bits(u_sp_128x64.u_dut.g_macros.g_row[0].g_col[1].u_tile.g_128x64.u_macro.rd_out),
             $bits(u_sp_2048x39.u_dut.g_macros.g_row[1].g_col[0].u_tile.g_2048x39.u_macro.rd_out),
             $bits(u_sp_256x256.u_dut.g_macros.g_row[0].g_col[0].u_tile.g_256x256.u_macro.rd_out),
             $bits(u_rf_128x64.u_dut.g_macros.g_row[2].g_col[0].u_tile.g_128x64.u_macro.rdata_out),
             $bits(u_rf_wide.u_dut.g_macros.g_row[15].g_col[2].u_tile.g_128x64.u_macro.rdata_out),
             $bits(u_rf_64x64.u_dut.g_macros.g_row[0].g_col[1].u_tile.g_64x64.u_macro.rdata_out),
             $bits(u_rf_32x46.u_dut.g_macros.g_row[0].g_col[4].u_tile.g_32x46.u_macro.rdata_out));
  end

endmodule
