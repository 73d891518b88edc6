// Coriander-FRB top level

module cor_top
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC, X polarization
    input logic i_adc_x_valid,
    input logic [ADC_DATA_W-1:0] i_adc_x_data,
    input logic [ADC_COUNT_W-1:0] i_adc_x_count,

    // ADC, Y polarization
    input logic i_adc_y_valid,
    input logic [ADC_DATA_W-1:0] i_adc_y_data,
    input logic [ADC_COUNT_W-1:0] i_adc_y_count,

    // Channel output stream
    output logic o_chan_tvalid,
    input logic i_chan_tready,
    output logic [CHAN_TDATA_W-1:0] o_chan_tdata,
    output logic o_chan_tlast,
    output logic [CHAN_TUSER_W-1:0] o_chan_tuser,

    // Dump stream
    output logic o_dump_tvalid,
    input logic i_dump_tready,
    output logic [DUMP_TDATA_W-1:0] o_dump_tdata,
    output logic [DUMP_TKEEP_W-1:0] o_dump_tkeep,
    output logic o_dump_tlast,
    output logic [DUMP_TUSER_W-1:0] o_dump_tuser,
    output logic [DUMP_TID_W-1:0] o_dump_tid,

    // Memory, AXI4 master write address
    output logic o_m_axi_awvalid,
    input logic i_m_axi_awready,
    output logic [AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [2:0] o_m_axi_awsize,
    output logic [1:0] o_m_axi_awburst,

    // Memory, write data
    output logic o_m_axi_wvalid,
    input logic i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic o_m_axi_wlast,

    // Memory, write response
    input logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input logic [AXI_ID_W-1:0] i_m_axi_bid,
    input logic [1:0] i_m_axi_bresp,

    // Memory, read address
    output logic o_m_axi_arvalid,
    input logic i_m_axi_arready,
    output logic [AXI_ID_W-1:0] o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [2:0] o_m_axi_arsize,
    output logic [1:0] o_m_axi_arburst,

    // Memory, read data
    input logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input logic [AXI_ID_W-1:0] i_m_axi_rid,
    input logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input logic [1:0] i_m_axi_rresp,
    input logic i_m_axi_rlast,

    // Control, AXI4-Lite slave
    input logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input logic [2:0] i_s_axil_awprot,
    input logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input logic [AXIL_STRB_W-1:0] i_s_axil_wstrb,
    output logic o_s_axil_bvalid,
    input logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input logic [2:0] i_s_axil_arprot,
    output logic o_s_axil_rvalid,
    input logic i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,

    // Interrupts
    output logic [NUM_INST-1:0] o_irq_inst,
    output logic o_irq_global
);

endmodule
