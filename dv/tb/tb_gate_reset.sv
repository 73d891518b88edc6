// Netlist reset check

module tb_gate_reset
  import cor_pkg::*;
();

  localparam int RESET_CLOCKS = 8;
  localparam int WATCH_CLOCKS = 64;
  localparam int CONTROL_W = 12 + NUM_INST + 1;

  logic clk;
  logic rst_n;
  int errors;

  // Inputs
  logic adc_x_valid;
  logic [ADC_DATA_W-1:0] adc_x_data;
  logic [ADC_COUNT_W-1:0] adc_x_count;
  logic adc_y_valid;
  logic [ADC_DATA_W-1:0] adc_y_data;
  logic [ADC_COUNT_W-1:0] adc_y_count;
  logic chan_tready;
  logic dump_tready;
  logic awready;
  logic wready;
  logic bvalid;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic axil_awvalid;
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_wvalid;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [AXIL_STRB_W-1:0] axil_wstrb;
  logic axil_bready;
  logic axil_arvalid;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_rready;

  // Stream and bus outputs
  logic chan_tvalid;
  logic [CHAN_TDATA_W-1:0] chan_tdata;
  logic chan_tlast;
  logic [CHAN_TUSER_W-1:0] chan_tuser;
  logic dump_tvalid;
  logic [DUMP_TDATA_W-1:0] dump_tdata;
  logic [DUMP_TKEEP_W-1:0] dump_tkeep;
  logic dump_tlast;
  logic [DUMP_TUSER_W-1:0] dump_tuser;
  logic [DUMP_TID_W-1:0] dump_tid;
  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rready;
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_arready;
  logic axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic [NUM_INST-1:0] irq_inst;
  logic irq_global;
  logic [CONTROL_W-1:0] control;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cor_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_adc_x_valid(adc_x_valid),
      .i_adc_x_data(adc_x_data),
      .i_adc_x_count(adc_x_count),
      .i_adc_y_valid(adc_y_valid),
      .i_adc_y_data(adc_y_data),
      .i_adc_y_count(adc_y_count),
      .o_chan_tvalid(chan_tvalid),
      .i_chan_tready(chan_tready),
      .o_chan_tdata(chan_tdata),
      .o_chan_tlast(chan_tlast),
      .o_chan_tuser(chan_tuser),
      .o_dump_tvalid(dump_tvalid),
      .i_dump_tready(dump_tready),
      .o_dump_tdata(dump_tdata),
      .o_dump_tkeep(dump_tkeep),
      .o_dump_tlast(dump_tlast),
      .o_dump_tuser(dump_tuser),
      .o_dump_tid(dump_tid),
      .o_m_axi_awvalid(awvalid),
      .i_m_axi_awready(awready),
      .o_m_axi_awid(awid),
      .o_m_axi_awaddr(awaddr),
      .o_m_axi_awlen(awlen),
      .o_m_axi_awsize(awsize),
      .o_m_axi_awburst(awburst),
      .o_m_axi_wvalid(wvalid),
      .i_m_axi_wready(wready),
      .o_m_axi_wdata(wdata),
      .o_m_axi_wstrb(wstrb),
      .o_m_axi_wlast(wlast),
      .i_m_axi_bvalid(bvalid),
      .o_m_axi_bready(bready),
      .i_m_axi_bid(bid),
      .i_m_axi_bresp(bresp),
      .o_m_axi_arvalid(arvalid),
      .i_m_axi_arready(arready),
      .o_m_axi_arid(arid),
      .o_m_axi_araddr(araddr),
      .o_m_axi_arlen(arlen),
      .o_m_axi_arsize(arsize),
      .o_m_axi_arburst(arburst),
      .i_m_axi_rvalid(rvalid),
      .o_m_axi_rready(rready),
      .i_m_axi_rid(rid),
      .i_m_axi_rdata(rdata),
      .i_m_axi_rresp(rresp),
      .i_m_axi_rlast(rlast),
      .i_s_axil_awvalid(axil_awvalid),
      .o_s_axil_awready(axil_awready),
      .i_s_axil_awaddr(axil_awaddr),
      .i_s_axil_awprot(axil_awprot),
      .i_s_axil_wvalid(axil_wvalid),
      .o_s_axil_wready(axil_wready),
      .i_s_axil_wdata(axil_wdata),
      .i_s_axil_wstrb(axil_wstrb),
      .o_s_axil_bvalid(axil_bvalid),
      .i_s_axil_bready(axil_bready),
      .o_s_axil_bresp(axil_bresp),
      .i_s_axil_arvalid(axil_arvalid),
      .o_s_axil_arready(axil_arready),
      .i_s_axil_araddr(axil_araddr),
      .i_s_axil_arprot(axil_arprot),
      .o_s_axil_rvalid(axil_rvalid),
      .i_s_axil_rready(axil_rready),
      .o_s_axil_rdata(axil_rdata),
      .o_s_axil_rresp(axil_rresp),
      .o_irq_inst(irq_inst),
      .o_irq_global(irq_global)
  );

  assign control = {
    chan_tvalid,
    dump_tvalid,
    awvalid,
    wvalid,
    bready,
    arvalid,
    rready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    irq_inst,
    irq_global
  };

  // Check the control outputs between clock edges
  task automatic check_known(input string phase, input int clock);
    if ($isunknown(control)) begin
      errors++;
      $error("%s clock %0d: control outputs unknown: %b", phase, clock, control);
    end
  endtask

  // Drive unknown inputs during reset, so that only the reset can make the
  // outputs known, then idle inputs with every sink ready
  task automatic drive_unknown();
    adc_x_valid = 'x;
    adc_x_data = 'x;
    adc_x_count = 'x;
    adc_y_valid = 'x;
    adc_y_data = 'x;
    adc_y_count = 'x;
    chan_tready = 'x;
    dump_tready = 'x;
    awready = 'x;
    wready = 'x;
    bvalid = 'x;
    bid = 'x;
    bresp = 'x;
    arready = 'x;
    rvalid = 'x;
    rid = 'x;
    rdata = 'x;
    rresp = 'x;
    rlast = 'x;
    axil_awvalid = 'x;
    axil_awaddr = 'x;
    axil_awprot = 'x;
    axil_wvalid = 'x;
    axil_wdata = 'x;
    axil_wstrb = 'x;
    axil_bready = 'x;
    axil_arvalid = 'x;
    axil_araddr = 'x;
    axil_arprot = 'x;
    axil_rready = 'x;
  endtask

  task automatic drive_idle();
    adc_x_valid = '0;
    adc_x_data = '0;
    adc_x_count = '0;
    adc_y_valid = '0;
    adc_y_data = '0;
    adc_y_count = '0;
    chan_tready = 1'b1;
    dump_tready = 1'b1;
    awready = 1'b1;
    wready = 1'b1;
    bvalid = '0;
    bid = '0;
    bresp = '0;
    arready = 1'b1;
    rvalid = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = '0;
    axil_awvalid = '0;
    axil_awaddr = '0;
    axil_awprot = '0;
    axil_wvalid = '0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_bready = 1'b1;
    axil_arvalid = '0;
    axil_araddr = '0;
    axil_arprot = '0;
    axil_rready = 1'b1;
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    drive_unknown();
    $display("gate reset: holding reset for %0d clocks from unknown state and inputs",
             RESET_CLOCKS);
    repeat (RESET_CLOCKS) @(negedge clk);
    check_known("reset", RESET_CLOCKS);
    rst_n = 1'b1;
    drive_idle();
    for (int clock = 0; clock < WATCH_CLOCKS; clock++) begin
      @(negedge clk);
      check_known("after reset", clock);
    end
    $display("gate reset: %0d clocks checked, %0d with unknown control outputs", WATCH_CLOCKS + 1,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
