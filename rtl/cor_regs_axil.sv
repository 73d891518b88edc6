// Control register AXI4-Lite front

module cor_regs_axil
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    output logic o_s_axil_bvalid,
    input logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    output logic o_s_axil_rvalid,
    input logic i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,

    // Register access
    output logic o_wr_valid,
    output logic [AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [AXIL_DATA_W-1:0] o_wr_data,
    input logic i_wr_hold,
    output logic [AXIL_ADDR_W-1:0] o_rd_addr,
    input logic [AXIL_DATA_W-1:0] i_rd_data,
    input logic i_rd_hold,
    input logic i_rd_hold_nxt
);

  localparam int WRITE_SLOTS = 2;
  localparam int SLOT_COUNT_W = 2;

  // Write address and data slots
  logic [SLOT_COUNT_W-1:0] aw_count_r;
  logic [SLOT_COUNT_W-1:0] aw_count_nxt;
  logic [AXIL_ADDR_W-1:0] aw_first_r;
  logic [AXIL_ADDR_W-1:0] aw_second_r;
  logic aw_ready_r;
  logic [SLOT_COUNT_W-1:0] w_count_r;
  logic [SLOT_COUNT_W-1:0] w_count_nxt;
  logic [AXIL_DATA_W-1:0] w_first_r;
  logic [AXIL_DATA_W-1:0] w_second_r;
  logic w_ready_r;
  logic aw_take;
  logic w_take;
  logic aw_have;
  logic w_have;
  logic wr_fire;
  logic b_valid_r;

  // Read address slot and response
  logic ar_ready_r;
  logic ar_full_r;
  logic ar_full_nxt;
  logic [AXIL_ADDR_W-1:0] ar_addr_r;
  logic ar_take;
  logic rd_fire;
  logic r_valid_r;
  logic [AXIL_DATA_W-1:0] r_data_r;

  // Every ready comes from a register, so no input reaches an output in the
  // same clock. A write is applied from its slots in the clock after its
  // handshake, and the second slot takes the next address or data word
  // meanwhile, which keeps one write per clock.
  assign o_s_axil_awready = aw_ready_r;
  assign o_s_axil_wready = w_ready_r;
  assign o_s_axil_arready = ar_ready_r;

  assign aw_take = i_s_axil_awvalid && aw_ready_r;
  assign w_take = i_s_axil_wvalid && w_ready_r;

  // Apply the oldest write once address, data and a response slot are present
  assign aw_have = aw_count_r != '0;
  assign w_have = w_count_r != '0;
  assign o_wr_addr = aw_first_r;
  assign o_wr_data = w_first_r;
  assign wr_fire = aw_have && w_have && !i_wr_hold && (!b_valid_r || i_s_axil_bready);

  assign aw_count_nxt = aw_count_r + SLOT_COUNT_W'(aw_take) - SLOT_COUNT_W'(wr_fire);
  assign w_count_nxt = w_count_r + SLOT_COUNT_W'(w_take) - SLOT_COUNT_W'(wr_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_r <= '0;
      w_count_r  <= '0;
      aw_ready_r <= 1'b0;
      w_ready_r  <= 1'b0;
      b_valid_r  <= 1'b0;
    end else begin
      aw_count_r <= aw_count_nxt;
      w_count_r  <= w_count_nxt;
      aw_ready_r <= aw_count_nxt != SLOT_COUNT_W'(WRITE_SLOTS);
      w_ready_r  <= w_count_nxt != SLOT_COUNT_W'(WRITE_SLOTS);
      b_valid_r  <= wr_fire || (b_valid_r && !i_s_axil_bready);
    end
  end

  // Shift the slots on a write and fill the first empty one
  always_ff @(posedge clk) begin
    if (wr_fire && (aw_count_r == SLOT_COUNT_W'(WRITE_SLOTS))) begin
      aw_first_r <= aw_second_r;
    end else if (aw_take && (aw_count_nxt == SLOT_COUNT_W'(1))) begin
      aw_first_r <= i_s_axil_awaddr;
    end
    if (aw_take && (aw_count_nxt == SLOT_COUNT_W'(WRITE_SLOTS))) begin
      aw_second_r <= i_s_axil_awaddr;
    end

    if (wr_fire && (w_count_r == SLOT_COUNT_W'(WRITE_SLOTS))) begin
      w_first_r <= w_second_r;
    end else if (w_take && (w_count_nxt == SLOT_COUNT_W'(1))) begin
      w_first_r <= i_s_axil_wdata;
    end
    if (w_take && (w_count_nxt == SLOT_COUNT_W'(WRITE_SLOTS))) begin
      w_second_r <= i_s_axil_wdata;
    end
  end

  assign o_wr_valid = wr_fire;
  assign o_s_axil_bvalid = b_valid_r;
  assign o_s_axil_bresp = RESP_OKAY;

  // Read in one clock once the response slot is free, holding the address
  // in its slot while the response waits. The read ready is also low in
  // every clock of a read hold, so a read is never taken during one.
  assign ar_take = i_s_axil_arvalid && ar_ready_r;
  assign o_rd_addr = ar_full_r ? ar_addr_r : i_s_axil_araddr;
  assign rd_fire = (ar_full_r || ar_take) && !i_rd_hold && (!r_valid_r || i_s_axil_rready);
  assign ar_full_nxt = (ar_full_r || ar_take) && !rd_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full_r  <= 1'b0;
      ar_ready_r <= 1'b0;
      r_valid_r  <= 1'b0;
    end else begin
      ar_full_r  <= ar_full_nxt;
      ar_ready_r <= !ar_full_nxt && !i_rd_hold_nxt;
      r_valid_r  <= rd_fire || (r_valid_r && !i_s_axil_rready);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take && !rd_fire) begin
      ar_addr_r <= i_s_axil_araddr;
    end
    if (rd_fire) begin
      r_data_r <= i_rd_data;
    end
  end

  assign o_s_axil_rvalid = r_valid_r;
  assign o_s_axil_rdata  = r_data_r;
  assign o_s_axil_rresp  = RESP_OKAY;

`ifndef SYNTHESIS
  // Quiet ports in reset and in the first clock after it
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !o_s_axil_awready && !o_s_axil_wready
      && !o_s_axil_arready && !o_s_axil_bvalid && !o_s_axil_rvalid);

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));

  // Slots never overflow, and a full slot pair holds its ready low
  a_aw_slots :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count_r <= SLOT_COUNT_W'(WRITE_SLOTS));
  a_w_slots :
  assert property (@(posedge clk) disable iff (!rst_n) w_count_r <= SLOT_COUNT_W'(WRITE_SLOTS));
  a_aw_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count_r == SLOT_COUNT_W'(WRITE_SLOTS) |-> !o_s_axil_awready);
  a_w_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_count_r == SLOT_COUNT_W'(WRITE_SLOTS) |-> !o_s_axil_wready);
  a_ar_full :
  assert property (@(posedge clk) disable iff (!rst_n) ar_full_r |-> !o_s_axil_arready);
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_hold |-> !o_s_axil_arready);

  // One write and one read applied at a time, each with a response slot
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> aw_have && w_have);
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_hold |-> !rd_fire);
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_hold |-> !wr_fire);
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_fire |-> !r_valid_r || i_s_axil_rready);
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !b_valid_r || i_s_axil_bready);

`endif

endmodule
