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
    input logic i_rd_hold
);

  logic live_r;
  logic aw_full_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic w_full_r;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic b_valid_r;
  logic r_valid_r;
  logic [AXIL_DATA_W-1:0] r_data_r;
  logic wr_fire;
  logic aw_take;
  logic w_take;
  logic ar_take;

  // Keep every ready low until the second clock after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Apply the write once address, data and a response slot are all present
  assign wr_fire = aw_full_r && w_full_r && !i_wr_hold && (!b_valid_r || i_s_axil_bready);

  assign o_s_axil_awready = live_r && (!aw_full_r || wr_fire);
  assign o_s_axil_wready = live_r && (!w_full_r || wr_fire);
  assign aw_take = i_s_axil_awvalid && o_s_axil_awready;
  assign w_take = i_s_axil_wvalid && o_s_axil_wready;

  // Write address and data holding registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      aw_full_r <= aw_take || (aw_full_r && !wr_fire);
      w_full_r  <= w_take || (w_full_r && !wr_fire);
      b_valid_r <= wr_fire || (b_valid_r && !i_s_axil_bready);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_r <= i_s_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_s_axil_wdata;
    end
  end

  assign o_wr_valid = wr_fire;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_s_axil_bvalid = b_valid_r;
  assign o_s_axil_bresp = RESP_OKAY;

  // Read in one clock, accepting the next address as the response leaves
  assign o_s_axil_arready = live_r && !i_rd_hold && (!r_valid_r || i_s_axil_rready);
  assign ar_take = i_s_axil_arvalid && o_s_axil_arready;
  assign o_rd_addr = i_s_axil_araddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= ar_take || (r_valid_r && !i_s_axil_rready);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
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
      o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> aw_full_r && w_full_r);
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_hold |-> !ar_take);
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !r_valid_r || i_s_axil_rready);
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> !b_valid_r || i_s_axil_bready);
`endif

endmodule
