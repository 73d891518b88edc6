// Two-port RAM checker for one size

module tb_ram_1r1w_unit #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 16,
    parameter int INDEX  = 0,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic i_wr_en;
  logic [ADDR_W-1:0] i_wr_addr;
  logic [WIDTH-1:0] i_wr_data;
  logic i_rd_en;
  logic [ADDR_W-1:0] i_rd_addr;
  logic [WIDTH-1:0] o_rd_data;

  cor_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .i_wr_en(i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_en(i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data)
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
      $error("ram_1r1w %0d (%0dx%0d) at %0t: %s", INDEX, DEPTH, WIDTH, $time, text);
    end
  endtask

  initial begin
    int seed;
    int reads;
    int writes;
    int collisions;
    int checked;
    bit expect_valid;
    logic [WIDTH-1:0] expected;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 130363 + INDEX));
    o_done = 1'b0;
    errors = 0;
    reads = 0;
    writes = 0;
    collisions = 0;
    checked = 0;
    expect_valid = 1'b0;
    expected = '0;
    i_wr_en = 1'b0;
    i_wr_addr = '0;
    i_wr_data = '0;
    i_rd_en = 1'b0;
    i_rd_addr = '0;
    foreach (written[index]) written[index] = 1'b0;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Check the word of the last read, held until the next read
      if (expect_valid) begin
        checked++;
        if (o_rd_data !== expected) begin
          fail($sformatf("read data %h, expected %h", o_rd_data, expected));
        end
      end

      // Drive both ports, sometimes at one address
      i_wr_en   = ($urandom_range(0, 99) < ((cycle < CYCLES / 4) ? 90 : 50));
      i_rd_en   = ($urandom_range(0, 99) < 60);
      i_wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      i_wr_data = random_word();
      if ($urandom_range(0, 99) < 20) begin
        i_rd_addr = i_wr_addr;
      end else begin
        i_rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end

      // Read sees the word before this clock's write
      if (i_rd_en) begin
        reads++;
        expect_valid = written[i_rd_addr];
        expected = model[i_rd_addr];
        if (i_wr_en && i_wr_addr == i_rd_addr && written[i_rd_addr]) collisions++;
      end
      if (i_wr_en) begin
        model[i_wr_addr]   = i_wr_data;
        written[i_wr_addr] = 1'b1;
        writes++;
      end
      @(negedge clk);
    end

    if (checked < CYCLES / 4) fail($sformatf("only %0d checked clocks", checked));
    if (collisions == 0) fail("no read met a write at one address");
    $display(
        "ram_1r1w %0d (%0dx%0d, %s): %0d writes, %0d reads, %0d collisions, %0d checks, %0d errors",
        INDEX, DEPTH, WIDTH, (DEPTH * WIDTH > 4096) ? "macros" : "flops", writes, reads,
        collisions, checked, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
