// AXI4 write master for the record and trace rings
`include "kp_defs.vh"

module kp_dma (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Record stream
    input  wire                                   s_rec_valid,
    output wire                                   s_rec_ready,
    input  wire [`KP_REC_W-1:0]                   s_rec_data,

    // Trace stream
    input  wire                                   s_trc_valid,
    output wire                                   s_trc_ready,
    input  wire [`KP_AXI_DATA_W-1:0]              s_trc_data,
    input  wire                                   s_trc_last,

    // Register port
    input  wire                                   s_reg_valid,
    input  wire                                   s_reg_write,
    input  wire [`KP_REG_ADDR_W-1:0]              s_reg_addr,
    input  wire [31:0]                            s_reg_wdata,
    output wire                                   s_reg_ready,
    output wire [31:0]                            s_reg_rdata,
    output wire                                   s_reg_error,

    // Interrupt events: record threshold, record error, trace threshold,
    // trace error, ring drop
    output wire [4:0]                             irq_event,

    // AXI4 write master
    output wire [`KP_AXI_ID_W-1:0]                m_axi_awid,
    output wire [`KP_AXI_ADDR_W-1:0]              m_axi_awaddr,
    output wire [7:0]                             m_axi_awlen,
    output wire [2:0]                             m_axi_awsize,
    output wire [1:0]                             m_axi_awburst,
    output wire                                   m_axi_awlock,
    output wire [3:0]                             m_axi_awcache,
    output wire [2:0]                             m_axi_awprot,
    output wire [3:0]                             m_axi_awqos,
    output wire                                   m_axi_awvalid,
    input  wire                                   m_axi_awready,
    output wire [`KP_AXI_DATA_W-1:0]              m_axi_wdata,
    output wire [`KP_AXI_STRB_W-1:0]              m_axi_wstrb,
    output wire                                   m_axi_wlast,
    output wire                                   m_axi_wvalid,
    input  wire                                   m_axi_wready,
    input  wire [`KP_AXI_ID_W-1:0]                m_axi_bid,
    input  wire [1:0]                             m_axi_bresp,
    input  wire                                   m_axi_bvalid,
    output wire                                   m_axi_bready
);

  // Port skeleton, to be replaced by the DMA design
  assign s_rec_ready   = 1'b1;
  assign s_trc_ready   = 1'b1;
  assign s_reg_ready   = s_reg_valid;
  assign s_reg_rdata   = 32'd0;
  assign s_reg_error   = 1'b1;
  assign irq_event     = 5'd0;
  assign m_axi_awid    = {`KP_AXI_ID_W{1'b0}};
  assign m_axi_awaddr  = {`KP_AXI_ADDR_W{1'b0}};
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata   = {`KP_AXI_DATA_W{1'b0}};
  assign m_axi_wstrb   = {`KP_AXI_STRB_W{1'b1}};
  assign m_axi_wlast   = 1'b0;
  assign m_axi_wvalid  = 1'b0;
  assign m_axi_bready  = 1'b0;

endmodule
