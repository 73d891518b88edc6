// Single-port RAM checker for one size

module tb_ram_sp_unit #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int INDEX  = 0,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic i_en;
  logic i_we;
  logic [ADDR_W-1:0] i_addr;
  logic [WIDTH-1:0] i_wdata;
  logic [WIDTH-1:0] o_rdata;

  cor_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .i_en(i_en),
      .i_we(i_we),
      .i_addr(i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  int errors;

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
      $error("ram_sp %0d (%0dx%0d) at %0t: %s", INDEX, DEPTH, WIDTH, $time, text);
    end
  endtask

  initial begin
    int seed;
    int reads;
    int writes;
    int checked;
    int hot_addr;
    bit expect_valid;
    logic [WIDTH-1:0] expected;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 104729 + INDEX));
    o_done = 1'b0;
    errors = 0;
    reads = 0;
    writes = 0;
    checked = 0;
    expect_valid = 1'b0;
    expected = '0;
    i_en = 1'b0;
    i_we = 1'b0;
    i_addr = '0;
    i_wdata = '0;
    foreach (written[index]) written[index] = 1'b0;
    hot_addr = int'($urandom_range(0, DEPTH - 1));
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Check the word of the last read, held across idle and write clocks
      if (expect_valid) begin
        checked++;
        if (o_rdata !== expected) begin
          fail($sformatf("read data %h, expected %h", o_rdata, expected));
        end
      end

      // Drive a random access, often near one address
      i_en = ($urandom_range(0, 99) < 80);
      i_we = ($urandom_range(0, 99) < ((cycle < CYCLES / 4) ? 70 : 40));
      if ($urandom_range(0, 99) < 20) begin
        i_addr = ADDR_W'((hot_addr + int'($urandom_range(0, 3))) % DEPTH);
      end else begin
        i_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
      i_wdata = random_word();

      // Update the model
      if (i_en && i_we) begin
        model[i_addr]   = i_wdata;
        written[i_addr] = 1'b1;
        writes++;
      end else if (i_en) begin
        reads++;
        expect_valid = written[i_addr];
        expected = model[i_addr];
      end
      @(negedge clk);
    end

    if (checked < CYCLES / 4) fail($sformatf("only %0d checked clocks", checked));
    $display("ram_sp %0d (%0dx%0d, %s): %0d writes, %0d reads, %0d checks, %0d errors", INDEX,
             DEPTH, WIDTH, (DEPTH * WIDTH > 4096) ? "macros" : "flops", writes, reads, checked,
             errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
