// Synchronous FIFO

module cor_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 16,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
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

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = (WIDTH * DEPTH) > FLOP_MAX_BITS;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  logic accept_r;
  logic push;
  logic pop;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] wr_addr_nxt;

  // Handshakes and fill level. o_ready stays low in reset and in the first
  // clock after it, so a push is never taken by logic that is being reset.
  assign o_ready = accept_r && (level_r != FULL_LEVEL);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_level = level_r;

  always_comb begin
    level_nxt = level_r;
    if (push && !pop) begin
      level_nxt = level_r + 1'b1;
    end else if (pop && !push) begin
      level_nxt = level_r - 1'b1;
    end
  end

  always_comb begin
    wr_addr_nxt = wr_addr_r;
    if (push) begin
      wr_addr_nxt = (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_r  <= 1'b0;
      level_r   <= '0;
      wr_addr_r <= '0;
    end else begin
      accept_r  <= 1'b1;
      level_r   <= level_nxt;
      wr_addr_r <= wr_addr_nxt;
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [ADDR_W-1:0] rd_addr_r;
    logic [ADDR_W-1:0] rd_addr_nxt;

    // Store pushed words
    always_ff @(posedge clk) begin
      if (push) begin
        mem_r[wr_addr_r] <= i_data;
      end
    end

    // Advance the head on a pop
    always_comb begin
      rd_addr_nxt = rd_addr_r;
      if (pop) begin
        rd_addr_nxt = (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_addr_r <= '0;
      end else begin
        rd_addr_r <= rd_addr_nxt;
      end
    end

    assign o_valid = (level_r != '0);
    assign o_data  = mem_r[rd_addr_r];

  end else begin : g_ram
    // The RAM has one clock of read latency, so words are prefetched into a
    // two-entry output buffer. A word reaches the head two clocks after the
    // edge that pushed it, and one read in flight plus one buffered word keep
    // one pop per clock. o_level counts words still in the RAM.
    localparam int BUF_DEPTH = 2;
    localparam int BUF_LEVEL_W = 2;

    logic [LEVEL_W-1:0] stored_r;
    logic [LEVEL_W-1:0] stored_nxt;
    logic [ADDR_W-1:0] rd_addr_r;
    logic [ADDR_W-1:0] rd_addr_nxt;
    logic ram_rd_en;
    logic [WIDTH-1:0] ram_rd_data;
    logic rd_pending_r;
    logic [BUF_LEVEL_W-1:0] buf_level_r;
    logic [BUF_LEVEL_W-1:0] buf_level_nxt;
    logic buf_head_r;
    logic buf_tail_r;
    logic [WIDTH-1:0] buf_data_r[BUF_DEPTH];

    cor_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .i_wr_en(push),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(i_data),
        .i_rd_en(ram_rd_en),
        .i_rd_addr(rd_addr_r),
        .o_rd_data(ram_rd_data)
    );

    // Issue a read while the buffer has a free slot
    assign ram_rd_en = (stored_r != '0) &&
        ((32'(buf_level_r) + 32'(rd_pending_r) < BUF_DEPTH) || pop);

    always_comb begin
      stored_nxt = stored_r;
      if (push && !ram_rd_en) begin
        stored_nxt = stored_r + 1'b1;
      end else if (ram_rd_en && !push) begin
        stored_nxt = stored_r - 1'b1;
      end
    end

    always_comb begin
      rd_addr_nxt = rd_addr_r;
      if (ram_rd_en) begin
        rd_addr_nxt = (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      end
    end

    // Count buffered words
    always_comb begin
      buf_level_nxt = buf_level_r;
      if (rd_pending_r && !pop) begin
        buf_level_nxt = buf_level_r + 1'b1;
      end else if (pop && !rd_pending_r) begin
        buf_level_nxt = buf_level_r - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stored_r     <= '0;
        rd_addr_r    <= '0;
        rd_pending_r <= 1'b0;
        buf_level_r  <= '0;
        buf_head_r   <= 1'b0;
        buf_tail_r   <= 1'b0;
      end else begin
        stored_r     <= stored_nxt;
        rd_addr_r    <= rd_addr_nxt;
        rd_pending_r <= ram_rd_en;
        buf_level_r  <= buf_level_nxt;
        if (pop) begin
          buf_head_r <= !buf_head_r;
        end
        if (rd_pending_r) begin
          buf_tail_r <= !buf_tail_r;
        end
      end
    end

    // Capture read data in the buffer
    always_ff @(posedge clk) begin
      if (rd_pending_r) begin
        buf_data_r[buf_tail_r] <= ram_rd_data;
      end
    end

    assign o_valid = (buf_level_r != '0);
    assign o_data  = buf_data_r[buf_head_r];

`ifndef SYNTHESIS
    // Buffer never overflows and RAM reads never run ahead of writes
    a_buf_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(buf_level_r) + 32'(rd_pending_r) <= BUF_DEPTH);
    a_ram_rd_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> stored_r != '0);
    a_ram_wr_room :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> stored_r < FULL_LEVEL);
    a_level_split :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(level_r) == 32'(stored_r) + 32'(rd_pending_r) + 32'(buf_level_r));
`endif
  end

`ifndef SYNTHESIS
  int level_expect;

  assign level_expect = int'(level_r) + int'(push) - int'(pop);

  // Handshakes and level bounds
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level_r < FULL_LEVEL);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level_r != '0);
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level_r <= FULL_LEVEL);
  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> level_r != '0);
  a_level_track :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> int'(level_r) == $past(
      level_expect
  ));
`endif

endmodule
