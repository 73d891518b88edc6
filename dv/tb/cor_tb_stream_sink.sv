// AXI4-Stream sink

module cor_tb_stream_sink
  import cor_tb_pkg::*;
#(
    parameter int DATA_W = 128,
    parameter int USER_W = 16,
    parameter int SEED_SALT = 23
) (
    input logic clk,
    input logic rst_n,

    input logic i_tvalid,
    output logic o_tready,
    input logic [DATA_W-1:0] i_tdata,
    input logic i_tlast,
    input logic [USER_W-1:0] i_tuser
);

  // Ready settings
  int unsigned ready_percent = 100;
  int unsigned stall_period = 0;
  int unsigned hold_clocks = 0;

  // Record and counts
  int record_fd = 0;
  longint unsigned beats;
  longint unsigned frames;
  int unsigned error_count;
  longint unsigned clock_count;

  logic stall_r;
  logic [DATA_W+USER_W:0] payload_r;

  cor_tb_rng rng;

  // Settings and the record start from their declarations, so that a test may set them at
  // time 0
  initial begin
    beats = 0;
    frames = 0;
    error_count = 0;
    clock_count = 0;
    rng = new(plusarg_seed(SEED_SALT));
  end

  // Ready from a percentage, a single-clock stall every stall_period clocks, or held low
  task automatic set_ready(input int unsigned percent, input int unsigned period);
    ready_percent = percent;
    stall_period  = period;
  endtask

  task automatic hold_low(input int unsigned clocks);
    hold_clocks = clocks;
  endtask

  task automatic open_record(input string path);
    record_fd = $fopen(path, "w");
    if (record_fd == 0) $error("sink: cannot open %s", path);
  endtask

  // Count beats and packets again from zero
  task automatic restart_counts();
    beats  = 0;
    frames = 0;
  endtask

  task automatic close_record();
    if (record_fd != 0) $fclose(record_fd);
    record_fd = 0;
  endtask

  always @(posedge clk) begin
    clock_count++;

    // Drive ready
    if (hold_clocks > 0) begin
      hold_clocks--;
      o_tready <= 1'b0;
    end else if (stall_period != 0 && clock_count % longint'(stall_period) == 0) begin
      o_tready <= 1'b0;
    end else begin
      o_tready <= rng.chance(ready_percent);
    end

    // Stable while stalled
    if (rst_n) begin
      if (stall_r && !i_tvalid) begin
        error_count++;
        $error("sink: TVALID dropped before TREADY");
      end
      if (stall_r && i_tvalid && payload_r != {i_tdata, i_tuser, i_tlast}) begin
        error_count++;
        $error("sink: payload changed while stalled");
      end
      if ($isunknown(i_tvalid)) begin
        error_count++;
        $error("sink: TVALID unknown");
      end
    end
    stall_r   <= rst_n && i_tvalid && !o_tready;
    payload_r <= {i_tdata, i_tuser, i_tlast};

    // Record accepted beats
    if (rst_n && i_tvalid && o_tready) begin
      beats++;
      if (i_tlast) frames++;
      if (record_fd != 0) $fwrite(record_fd, "%h %h %h\n", i_tdata, i_tlast, i_tuser);
    end
  end

endmodule
