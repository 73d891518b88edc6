// Buffer level watcher

module cor_tb_level_watch
  import cor_tb_pkg::*;
#(
    parameter string NAME = "level",
    parameter int unsigned DEPTH = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] i_level
);

  int unsigned peak;
  longint unsigned clocks;
  longint unsigned peak_clock;
  initial begin
    peak = 0;
    clocks = 0;
    peak_clock = 0;
  end

  // Track the highest level out of reset
  always @(posedge clk) begin
    clocks++;
    if (rst_n === 1'b1 && !$isunknown(i_level) && i_level > peak) begin
      peak = i_level;
      peak_clock = clocks;
    end
  end

  // Report it into the log and the output folder
  final begin
    int fd;
    $display("tb: %s peak level %0d of %0d, first reached at clock %0d", NAME, peak, DEPTH,
             peak_clock);
    fd = $fopen({plusarg_outdir(), "/", NAME, "_peak.txt"}, "w");
    if (fd != 0) begin
      $fwrite(fd, "%s_peak %0d\n%s_depth %0d\n%s_peak_clock %0d\n", NAME, peak, NAME, DEPTH, NAME,
              peak_clock);
      $fclose(fd);
    end
  end

endmodule
