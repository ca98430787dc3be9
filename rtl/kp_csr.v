// Register file, shadow configuration and commits, time base and interrupts
`include "kp_defs.vh"

module kp_csr #(
    parameter ENABLE_WAVE    = 1,
    parameter ENABLE_PSD_MAP = 1,
    parameter ENABLE_COINC   = 1,
    parameter TIME_LAG       = 8
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // APB4 slave
    input  wire [`KP_APB_ADDR_W-1:0]              s_apb_paddr,
    input  wire                                   s_apb_psel,
    input  wire                                   s_apb_penable,
    input  wire                                   s_apb_pwrite,
    input  wire [31:0]                            s_apb_pwdata,
    input  wire [3:0]                             s_apb_pstrb,
    input  wire [2:0]                             s_apb_pprot,
    output wire                                   s_apb_pready,
    output wire [31:0]                            s_apb_prdata,
    output wire                                   s_apb_pslverr,

    // Interrupt
    input  wire                                   pps,
    output wire                                   irq,
    input  wire [`KP_IRQ_W-1:0]                   irq_set,

    // Time base
    output wire [`KP_TIME_W-1:0]                  time_now,
    output wire [`KP_TIME_W-1:0]                  time_lagged,
    output wire                                   pps_pulse,

    // Channel configuration and status
    output wire                                   run,
    output wire [`KP_NUM_CH*`KP_CH_CFG_W-1:0]     ch_cfg_shadow,
    output wire [`KP_NUM_CH-1:0]                  ch_cfg_pending,
    input  wire [`KP_NUM_CH-1:0]                  ch_cfg_take,
    input  wire [`KP_NUM_CH*`KP_CH_STATUS_W-1:0]  ch_status,
    output wire [`KP_NUM_CH*`KP_CH_STATUS_W-1:0]  ch_status_clear,
    input  wire [`KP_NUM_CH*`KP_BASELINE_W-1:0]   ch_baseline,

    // Counters and statistics
    input  wire [`KP_NUM_CH-1:0]                  ch_trigger,
    input  wire [`KP_NUM_CH-1:0]                  rob_drop,
    input  wire [6:0]                             rob_occupancy,
    input  wire [7:0]                             class_latency_max,
    output wire                                   class_latency_clear,

    // Forest register port
    output wire                                   m_tree_reg_valid,
    output wire                                   m_tree_reg_write,
    output wire [`KP_REG_ADDR_W-1:0]              m_tree_reg_addr,
    output wire [31:0]                            m_tree_reg_wdata,
    input  wire                                   m_tree_reg_ready,
    input  wire [31:0]                            m_tree_reg_rdata,
    input  wire                                   m_tree_reg_error,

    // DMA register port
    output wire                                   m_dma_reg_valid,
    output wire                                   m_dma_reg_write,
    output wire [`KP_REG_ADDR_W-1:0]              m_dma_reg_addr,
    output wire [31:0]                            m_dma_reg_wdata,
    input  wire                                   m_dma_reg_ready,
    input  wire [31:0]                            m_dma_reg_rdata,
    input  wire                                   m_dma_reg_error
);

  // Port skeleton, to be replaced by the register file design
  assign s_apb_pready        = rst_n & s_apb_psel & s_apb_penable;
  assign s_apb_prdata        = 32'd0;
  assign s_apb_pslverr       = 1'b1;
  assign irq                 = 1'b0;
  assign time_now            = {`KP_TIME_W{1'b0}};
  assign time_lagged         = {`KP_TIME_W{1'b0}};
  assign pps_pulse           = 1'b0;
  assign run                 = 1'b0;
  assign ch_cfg_shadow       = {`KP_NUM_CH*`KP_CH_CFG_W{1'b0}};
  assign ch_cfg_pending      = {`KP_NUM_CH{1'b0}};
  assign ch_status_clear     = {`KP_NUM_CH*`KP_CH_STATUS_W{1'b0}};
  assign class_latency_clear = 1'b0;
  assign m_tree_reg_valid    = 1'b0;
  assign m_tree_reg_write    = 1'b0;
  assign m_tree_reg_addr     = {`KP_REG_ADDR_W{1'b0}};
  assign m_tree_reg_wdata    = 32'd0;
  assign m_dma_reg_valid     = 1'b0;
  assign m_dma_reg_write     = 1'b0;
  assign m_dma_reg_addr      = {`KP_REG_ADDR_W{1'b0}};
  assign m_dma_reg_wdata     = 32'd0;

endmodule
