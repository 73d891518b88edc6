// RAM-backed stream FIFO

module cor_mem_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 64,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int LEVEL_W = $clog2(DEPTH + 4)
) (
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    output logic o_ready,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    input logic i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_W = 2;

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [ADDR_W-1:0] wr_next_r;
  logic [ADDR_W-1:0] rd_next_r;
  logic [LEVEL_W-1:0] ram_count_r;
  logic [LEVEL_W-1:0] level_r;
  logic read_pending_r;
  logic [SKID_W-1:0] skid_count_r;
  logic [WIDTH-1:0] skid_data_r[SKID_DEPTH];

  logic push;
  logic pop;
  logic read_en;
  logic [WIDTH-1:0] ram_rdata;
  logic [SKID_W:0] skid_after_pop;
  logic land_index;

  // Push and pop
  assign o_ready = rst_n && (ram_count_r < LEVEL_W'(DEPTH));
  assign push = i_valid && o_ready;
  assign o_valid = skid_count_r != '0;
  assign pop = o_valid && i_ready;
  assign o_data = skid_data_r[0];
  assign o_level = level_r;

  // Prefetch while the skid buffer has room for the word in flight
  assign skid_after_pop = {1'b0, skid_count_r} + {2'b00, read_pending_r} - {2'b00, pop};
  assign read_en = (ram_count_r != '0) && (skid_after_pop < (SKID_W + 1)'(SKID_DEPTH));

  cor_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .i_wr_en(push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en(read_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rdata)
  );

  // Step each pointer to a register that holds its successor, so the increment
  // starts from a flop of small fan-out and not from the address net of every
  // RAM tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      wr_next_r <= ADDR_W'(1);
      rd_next_r <= ADDR_W'(1);
      ram_count_r <= '0;
      level_r <= '0;
      read_pending_r <= 1'b0;
      skid_count_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r  <= wr_next_r;
        wr_next_r <= wr_next_r + 1'b1;
      end
      if (read_en) begin
        rd_ptr_r  <= rd_next_r;
        rd_next_r <= rd_next_r + 1'b1;
      end
      ram_count_r <= ram_count_r + LEVEL_W'(push) - LEVEL_W'(read_en);
      level_r <= level_r + LEVEL_W'(push) - LEVEL_W'(pop);
      read_pending_r <= read_en;
      skid_count_r <= skid_count_r + SKID_W'(read_pending_r) - SKID_W'(pop);
    end
  end

  // Skid buffer, head in entry 0
  assign land_index = skid_count_r[0] ^ pop;

  always_ff @(posedge clk) begin
    if (pop) begin
      skid_data_r[0] <= skid_data_r[1];
    end
    if (read_pending_r) begin
      skid_data_r[land_index] <= ram_rdata;
    end
  end

`ifndef SYNTHESIS
  // FIFO invariants
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_valid |-> o_ready);
  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) skid_count_r <= SKID_W'(SKID_DEPTH));
  a_level_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_r == ram_count_r + LEVEL_W'(read_pending_r) + LEVEL_W'(skid_count_r));
  a_next_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_next_r == wr_ptr_r + 1'b1) && (rd_next_r == rd_ptr_r + 1'b1));
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
