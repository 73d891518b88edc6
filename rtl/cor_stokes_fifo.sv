// Stokes output FIFO

module cor_stokes_fifo #(
    parameter  int WIDTH   = 64,
    parameter  int DEPTH   = 32,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    input logic i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int BUF_DEPTH = 2;
  localparam int BUF_LEVEL_W = 2;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] stored_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic rd_pending_r;
  logic [BUF_LEVEL_W-1:0] buf_level_r;
  logic buf_head_r;
  logic buf_tail_r;
  logic [WIDTH-1:0] buf_data_r[BUF_DEPTH];
  logic empty;
  logic through;
  logic store;
  logic buf_pop;
  logic bypass;
  logic ram_wr_en;
  logic ram_rd_en;
  logic [BUF_LEVEL_W-1:0] buf_fill;
  logic [WIDTH-1:0] ram_rd_data;

  // A word pushed into the empty FIFO is offered in the same clock and leaves
  // without being stored if it is popped. This keeps a reserved place of the
  // port from staying taken for a clock or more after its beat was moved,
  // which would drop the next sample of an instance at N_f = 1 whenever
  // another instance delays its last beat. A word that stays goes to the
  // output buffer while the RAM holds nothing, behind a word that the RAM
  // returns in the same clock. Later words go through the RAM, which has one
  // clock of read latency, and one read in flight plus the two buffered words
  // keep one pop per clock with no bubble.
  assign empty = buf_level_r == '0;
  assign through = i_push && i_pop && empty;
  assign store = i_push && !through;
  assign buf_pop = i_pop && !empty;
  assign bypass = store && (stored_r == '0) &&
      (32'(buf_level_r) + 32'(rd_pending_r) + 1 - 32'(buf_pop) <= BUF_DEPTH);
  assign ram_wr_en = store && !bypass;
  assign ram_rd_en = (stored_r != '0) &&
      ((32'(buf_level_r) + 32'(rd_pending_r) < BUF_DEPTH) || buf_pop);
  assign buf_fill = BUF_LEVEL_W'(bypass) + BUF_LEVEL_W'(rd_pending_r);

  cor_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .i_wr_en(ram_wr_en),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_data),
      .i_rd_en(ram_rd_en),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(ram_rd_data)
  );

  // Count words and step the addresses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_r <= '0;
      stored_r <= '0;
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      rd_pending_r <= 1'b0;
      buf_level_r <= '0;
      buf_head_r <= 1'b0;
      buf_tail_r <= 1'b0;
    end else begin
      level_r <= level_r + LEVEL_W'(i_push) - LEVEL_W'(i_pop);
      stored_r <= stored_r + LEVEL_W'(ram_wr_en) - LEVEL_W'(ram_rd_en);
      rd_pending_r <= ram_rd_en;
      buf_level_r <= buf_level_r + buf_fill - BUF_LEVEL_W'(buf_pop);
      if (ram_wr_en) begin
        wr_addr_r <= (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
      end
      if (ram_rd_en) begin
        rd_addr_r <= (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      end
      if (buf_pop) begin
        buf_head_r <= !buf_head_r;
      end
      buf_tail_r <= buf_tail_r ^ buf_fill[0];
    end
  end

  // Fill the output buffer from the RAM, then from the bypass
  always_ff @(posedge clk) begin
    if (rd_pending_r) begin
      buf_data_r[buf_tail_r] <= ram_rd_data;
    end
    if (bypass) begin
      buf_data_r[buf_tail_r^rd_pending_r] <= i_data;
    end
  end

  assign o_valid = !empty || i_push;
  assign o_data  = empty ? i_data : buf_data_r[buf_head_r];
  assign o_level = level_r;

`ifndef SYNTHESIS
  // Never over- or underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_push |-> level_r < LEVEL_W'(DEPTH) || i_pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_pop |-> o_valid);
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level_r <= LEVEL_W'(DEPTH));
  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en |-> stored_r < LEVEL_W'(DEPTH));
  a_ram_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> stored_r != '0);
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buf_level_r) + 32'(rd_pending_r) <= BUF_DEPTH);
  a_buf_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buf_level_r) + 32'(buf_fill) - 32'(buf_pop) <= BUF_DEPTH);
  a_level_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(level_r) == 32'(stored_r) + 32'(rd_pending_r) + 32'(buf_level_r));
  // The head never idles while words wait
  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level_r == '0));
`endif

endmodule
