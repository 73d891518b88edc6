// FIFO checker for one size

module tb_fifo_unit #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int INDEX  = 0,
    parameter int CYCLES = 20000,
    parameter int RESETS = 3
) (
    input  logic clk,
    output logic o_done,
    output int   o_errors
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam bit USES_RAM = (WIDTH * DEPTH) > 4096;
  localparam int HEAD_LATENCY = USES_RAM ? 2 : 0;
  localparam int STREAM_SLACK = 4;

  typedef enum int {
    PHASE_FILL,
    PHASE_DRAIN,
    PHASE_RANDOM,
    PHASE_STREAM
  } phase_e;

  logic rst_n;
  logic i_valid;
  logic o_ready;
  logic [WIDTH-1:0] i_data;
  logic o_valid;
  logic i_ready;
  logic [WIDTH-1:0] o_data;
  logic [LEVEL_W-1:0] o_level;

  cor_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data(i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data(o_data),
      .o_level(o_level)
  );

  logic [WIDTH-1:0] model[$];
  int errors;
  int pushes;
  int pops;
  int full_seen;
  int empty_seen;
  int head_wait;
  bit accepting;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 10) begin
      $error("fifo %0d (%0dx%0d) at %0t: %s", INDEX, DEPTH, WIDTH, $time, text);
    end
  endtask

  // Compare outputs against the queue before the next edge
  task automatic check_outputs(bit in_reset_exit);
    if (32'(o_level) != model.size()) begin
      fail($sformatf("level %0d, expected %0d", o_level, model.size()));
    end
    if (o_ready != (accepting && model.size() < DEPTH)) begin
      fail($sformatf(
           "o_ready %0b at level %0d, %s",
           o_ready,
           model.size(),
           accepting ? "out of reset" : "in or just after reset"
           ));
    end
    if (o_valid && model.size() == 0) begin
      fail("o_valid while empty");
    end
    if (o_valid && model.size() != 0 && o_data !== model[0]) begin
      fail($sformatf("head %h, expected %h", o_data, model[0]));
    end
    if (in_reset_exit && (o_valid || o_ready || o_level != 0)) begin
      fail("not empty after reset");
    end
    if (model.size() != 0 && !o_valid) begin
      head_wait++;
      if (head_wait > HEAD_LATENCY) begin
        fail($sformatf("head not valid %0d clocks after a push", head_wait));
      end
    end else begin
      head_wait = 0;
    end
    if (model.size() == DEPTH) full_seen++;
    if (model.size() == 0) empty_seen++;
  endtask

  // Predict the handshakes of the coming edge
  task automatic apply_edge(bit resetting);
    accepting = !resetting;
    if (resetting) begin
      model.delete();
      head_wait = 0;
      return;
    end
    if (o_valid && i_ready) begin
      void'(model.pop_front());
      pops++;
    end
    if (i_valid && o_ready) begin
      model.push_back(i_data);
      pushes++;
    end
  endtask

  initial begin
    int seed;
    int cycle;
    int phase_left;
    int push_percent;
    int pop_percent;
    int reset_at[RESETS];
    int reset_left;
    int stream_pushes;
    int stream_pops;
    int stream_cycles;
    bit reset_exit;
    phase_e phase;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 7919 + INDEX));
    o_done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_seen = 0;
    empty_seen = 0;
    head_wait = 0;
    accepting = 1'b0;
    rst_n = 1'b0;
    i_valid = 1'b0;
    i_ready = 1'b0;
    i_data = '0;
    for (int index = 0; index < RESETS; index++) begin
      reset_at[index] = (CYCLES / (RESETS + 1)) * (index + 1) + int'($urandom_range(0, 99));
    end

    // Reset from a random start state
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_exit = 1'b1;
    phase = PHASE_FILL;
    phase_left = 0;
    push_percent = 0;
    pop_percent = 0;
    reset_left = 0;
    stream_pushes = 0;
    stream_pops = 0;
    stream_cycles = 0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      check_outputs(reset_exit);
      reset_exit = 1'b0;

      // Pick the next traffic phase
      if (phase_left == 0) begin
        if (phase == PHASE_STREAM && DEPTH > 1 && stream_cycles > STREAM_SLACK) begin
          if (stream_pushes < stream_cycles - STREAM_SLACK || stream_pops < stream_cycles - STREAM_SLACK) begin
            fail($sformatf(
                 "stream of %0d clocks moved %0d in, %0d out",
                 stream_cycles,
                 stream_pushes,
                 stream_pops
                 ));
          end
        end
        phase = phase_e'($urandom_range(0, 3));
        phase_left = int'($urandom_range(1, 3 * DEPTH + 8));
        stream_pushes = 0;
        stream_pops = 0;
        stream_cycles = 0;
        case (phase)
          PHASE_FILL: begin
            push_percent = 90;
            pop_percent  = 10;
          end
          PHASE_DRAIN: begin
            push_percent = 10;
            pop_percent  = 90;
          end
          PHASE_RANDOM: begin
            push_percent = int'($urandom_range(20, 80));
            pop_percent  = int'($urandom_range(20, 80));
          end
          default: begin
            push_percent = 100;
            pop_percent  = 100;
          end
        endcase
      end
      phase_left--;

      // Drive the inputs
      i_valid = ($urandom_range(0, 99) < push_percent);
      i_ready = ($urandom_range(0, 99) < pop_percent);
      i_data  = random_word();

      // Reset in mid-traffic
      for (int index = 0; index < RESETS; index++) begin
        if (cycle == reset_at[index]) begin
          reset_left = int'($urandom_range(1, 3));
          $display("fifo %0d: reset at cycle %0d with %0d words inside", INDEX, cycle,
                   model.size());
        end
      end
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
        reset_exit = (reset_left == 0);
      end else begin
        rst_n = 1'b1;
      end

      if (phase == PHASE_STREAM && !rst_n) begin
        phase_left = 0;
        stream_cycles = 0;
      end else if (phase == PHASE_STREAM) begin
        stream_cycles++;
        if (i_valid && o_ready) stream_pushes++;
        if (o_valid && i_ready) stream_pops++;
      end

      apply_edge(!rst_n);
      @(negedge clk);
      if (cycle % 5000 == 4999) begin
        $display("fifo %0d: cycle %0d, %0d pushed, %0d popped", INDEX, cycle + 1, pushes, pops);
      end
    end

    // Coverage of full and empty
    if (full_seen == 0) fail("never full");
    if (empty_seen == 0) fail("never empty");
    $display(
        "fifo %0d (%0dx%0d, %s): %0d pushed, %0d popped, full %0d clocks, empty %0d clocks, %0d errors",
        INDEX, DEPTH, WIDTH, USES_RAM ? "RAM" : "flops", pushes, pops, full_seen, empty_seen,
        errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
