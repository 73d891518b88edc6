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

  localparam int STAGE_DEPTH = 2;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] stored_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic rd_pending_r;
  logic head_valid_r;
  logic spare_valid_r;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] spare_r;
  logic head_pop;
  logic bypass;
  logic ram_wr_en;
  logic ram_rd_en;
  logic [WIDTH-1:0] ram_rd_data;
  logic [1:0] kept;
  logic [1:0] staged;
  logic [WIDTH-1:0] arrival_first;
  logic head_load;
  logic spare_load;
  logic [WIDTH-1:0] head_nxt;
  logic [WIDTH-1:0] spare_nxt;

  // The port reads the head register straight, and a spare register and one
  // RAM read in flight keep one pop per clock with no bubble. A pushed word
  // goes past the RAM into the output stage while the RAM holds nothing and
  // the stage has room behind the word that the RAM returns in the same clock.
  assign head_pop = i_pop && head_valid_r;
  assign kept = 2'(head_valid_r) + 2'(spare_valid_r) - 2'(head_pop);
  assign bypass = i_push && (stored_r == '0) &&
      (32'(kept) + 32'(rd_pending_r) < STAGE_DEPTH);
  assign ram_wr_en = i_push && !bypass;
  assign ram_rd_en = (stored_r != '0) && (32'(kept) + 32'(rd_pending_r) < STAGE_DEPTH);
  assign staged = kept + 2'(rd_pending_r) + 2'(bypass);
  assign arrival_first = rd_pending_r ? ram_rd_data : i_data;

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

  // Refill the head from the spare, then from the arriving words
  always_comb begin
    head_load  = !head_valid_r || head_pop;
    spare_load = 1'b0;
    head_nxt   = spare_valid_r ? spare_r : arrival_first;
    spare_nxt  = arrival_first;
    if (kept == 2'd0) begin
      spare_load = staged == 2'd2;
      spare_nxt  = i_data;
    end else if (kept == 2'd1) begin
      spare_load = staged == 2'd2;
    end
  end

  // Count words and step the addresses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_r <= '0;
      stored_r <= '0;
      wr_addr_r <= '0;
      rd_addr_r <= '0;
      rd_pending_r <= 1'b0;
      head_valid_r <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      level_r <= level_r + LEVEL_W'(i_push) - LEVEL_W'(head_pop);
      stored_r <= stored_r + LEVEL_W'(ram_wr_en) - LEVEL_W'(ram_rd_en);
      rd_pending_r <= ram_rd_en;
      head_valid_r <= staged != 2'd0;
      spare_valid_r <= staged == 2'd2;
      if (ram_wr_en) begin
        wr_addr_r <= (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
      end
      if (ram_rd_en) begin
        rd_addr_r <= (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
      end
    end
  end

  // Clear the head while the FIFO is empty, so the port reads zero when idle
  always_ff @(posedge clk) begin
    if (!rst_n || (staged == 2'd0)) begin
      head_r <= '0;
    end else if (head_load) begin
      head_r <= head_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_load) begin
      spare_r <= spare_nxt;
    end
  end

  assign o_valid = head_valid_r;
  assign o_data  = head_r;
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
  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(head_valid_r) + 32'(spare_valid_r) + 32'(rd_pending_r) <= STAGE_DEPTH);
  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(kept) + 32'(rd_pending_r) + 32'(bypass) <= STAGE_DEPTH);
  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_r |-> head_valid_r);
  a_level_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(level_r) == 32'(stored_r) + 32'(rd_pending_r) + 32'(head_valid_r) + 32'(spare_valid_r));

  // The head never idles while words wait, and a stalled head holds
  a_valid_level :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid == (level_r != '0));
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid && !i_pop |=> o_valid && $stable(o_data));
  a_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_valid |-> o_data == '0);
`endif

endmodule
