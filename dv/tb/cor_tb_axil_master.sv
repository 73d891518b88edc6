// AXI4-Lite master

module cor_tb_axil_master
  import cor_tb_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int DATA_W = 32,
    parameter int SEED_SALT = 11
) (
    input logic clk,
    input logic rst_n,

    output logic o_awvalid,
    input logic i_awready,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [2:0] o_awprot,
    output logic o_wvalid,
    input logic i_wready,
    output logic [DATA_W-1:0] o_wdata,
    output logic [DATA_W/8-1:0] o_wstrb,
    input logic i_bvalid,
    output logic o_bready,
    input logic [1:0] i_bresp,
    output logic o_arvalid,
    input logic i_arready,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [2:0] o_arprot,
    input logic i_rvalid,
    output logic o_rready,
    input logic [DATA_W-1:0] i_rdata,
    input logic [1:0] i_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Delay settings, zero gives back-to-back transfers
  int unsigned max_delay;
  int unsigned ready_percent;
  int unsigned error_count;
  int unsigned timeout_clocks;
  longint unsigned edge_count;

  cor_tb_rng rng;

  initial begin
    max_delay = 0;
    ready_percent = 100;
    error_count = 0;
    timeout_clocks = 100000;
    edge_count = 0;
    rng = new(plusarg_seed(SEED_SALT));
    o_awvalid = 1'b0;
    o_wvalid = 1'b0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
    o_awaddr = '0;
    o_awprot = '0;
    o_wdata = '0;
    o_wstrb = '0;
    o_araddr = '0;
    o_arprot = '0;
  end

  always @(posedge clk) edge_count++;

  task automatic set_timing(input int unsigned delay_clocks, input int unsigned ready_pct);
    max_delay = delay_clocks;
    ready_percent = ready_pct;
  endtask

  function automatic int unsigned pick_delay();
    return (max_delay == 0) ? 0 : rng.range(0, max_delay);
  endfunction

  // Write one register, called right after a clock edge
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    bit aw_done;
    bit w_done;
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned clocks;
    aw_done  = 1'b0;
    w_done   = 1'b0;
    aw_delay = pick_delay();
    w_delay  = pick_delay();
    clocks   = 0;
    o_awaddr <= addr;
    o_wdata  <= data;
    o_wstrb  <= '1;
    forever begin
      o_awvalid <= !aw_done && clocks >= aw_delay;
      o_wvalid  <= !w_done && clocks >= w_delay;
      o_bready  <= rng.chance(ready_percent);
      @(posedge clk);
      clocks++;
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
      end
      if (o_wvalid && i_wready) w_done = 1'b1;
      if (o_bready && i_bvalid) begin
        if (!aw_done || !w_done) begin
          error_count++;
          $error("axil: write response before address and data for %h", addr);
        end
        if (i_bresp != RESP_OKAY) begin
          error_count++;
          $error("axil: write %h response %0d", addr, i_bresp);
        end
        break;
      end
      if (clocks > timeout_clocks) begin
        error_count++;
        $error("axil: write %h timed out", addr);
        break;
      end
    end
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_bready  <= 1'b0;
  endtask

  // Read one register, called right after a clock edge
  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    bit ar_done;
    int unsigned ar_delay;
    int unsigned clocks;
    ar_done = 1'b0;
    ar_delay = pick_delay();
    clocks = 0;
    data = '0;
    o_araddr <= addr;
    forever begin
      o_arvalid <= !ar_done && clocks >= ar_delay;
      o_rready  <= rng.chance(ready_percent);
      @(posedge clk);
      clocks++;
      if (o_arvalid && i_arready) begin
        ar_done = 1'b1;
      end
      if (o_rready && i_rvalid) begin
        if (!ar_done) begin
          error_count++;
          $error("axil: read data before address for %h", addr);
        end
        if (i_rresp != RESP_OKAY) begin
          error_count++;
          $error("axil: read %h response %0d", addr, i_rresp);
        end
        data = i_rdata;
        break;
      end
      if (clocks > timeout_clocks) begin
        error_count++;
        $error("axil: read %h timed out", addr);
        break;
      end
    end
    o_arvalid <= 1'b0;
    o_rready  <= 1'b0;
  endtask

endmodule
