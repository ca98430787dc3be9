// Miter of the DMA master against a mutated copy from one power-up state
`include "kp_defs.vh"

module kp_dma_miter (
    input wire clk,

    // Free inputs, shared by both copies
    input wire                      rst_n,
    input wire                      s_rec_valid,
    input wire [     `KP_REC_W-1:0] s_rec_data,
    input wire                      s_trc_valid,
    input wire [`KP_AXI_DATA_W-1:0] s_trc_data,
    input wire                      s_trc_last,
    input wire                      s_reg_valid,
    input wire                      s_reg_write,
    input wire [`KP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [              31:0] s_reg_wdata,
    input wire                      m_axi_awready,
    input wire                      m_axi_wready,
    input wire [  `KP_AXI_ID_W-1:0] m_axi_bid,
    input wire [               1:0] m_axi_bresp,
    input wire                      m_axi_bvalid
);

  `include "miter_reset.svh"

  // Outputs of each copy
  wire gold_s_rec_ready;
  wire gold_s_trc_ready;
  wire gold_s_reg_ready;
  wire [31:0] gold_s_reg_rdata;
  wire gold_s_reg_error;
  wire [4:0] gold_irq_event;
  wire [7:0] gold_rec_drop_items;
  wire [`KP_AXI_ID_W-1:0] gold_m_axi_awid;
  wire [`KP_AXI_ADDR_W-1:0] gold_m_axi_awaddr;
  wire [7:0] gold_m_axi_awlen;
  wire [2:0] gold_m_axi_awsize;
  wire [1:0] gold_m_axi_awburst;
  wire gold_m_axi_awlock;
  wire [3:0] gold_m_axi_awcache;
  wire [2:0] gold_m_axi_awprot;
  wire [3:0] gold_m_axi_awqos;
  wire gold_m_axi_awvalid;
  wire [`KP_AXI_DATA_W-1:0] gold_m_axi_wdata;
  wire [`KP_AXI_STRB_W-1:0] gold_m_axi_wstrb;
  wire gold_m_axi_wlast;
  wire gold_m_axi_wvalid;
  wire gold_m_axi_bready;

  wire gate_s_rec_ready;
  wire gate_s_trc_ready;
  wire gate_s_reg_ready;
  wire [31:0] gate_s_reg_rdata;
  wire gate_s_reg_error;
  wire [4:0] gate_irq_event;
  wire [7:0] gate_rec_drop_items;
  wire [`KP_AXI_ID_W-1:0] gate_m_axi_awid;
  wire [`KP_AXI_ADDR_W-1:0] gate_m_axi_awaddr;
  wire [7:0] gate_m_axi_awlen;
  wire [2:0] gate_m_axi_awsize;
  wire [1:0] gate_m_axi_awburst;
  wire gate_m_axi_awlock;
  wire [3:0] gate_m_axi_awcache;
  wire [2:0] gate_m_axi_awprot;
  wire [3:0] gate_m_axi_awqos;
  wire gate_m_axi_awvalid;
  wire [`KP_AXI_DATA_W-1:0] gate_m_axi_wdata;
  wire [`KP_AXI_STRB_W-1:0] gate_m_axi_wstrb;
  wire gate_m_axi_wlast;
  wire gate_m_axi_wvalid;
  wire gate_m_axi_bready;

  // Design and mutated copy
  kp_dma gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_rec_valid(s_rec_valid),
      .s_rec_ready(gold_s_rec_ready),
      .s_rec_data(s_rec_data),
      .s_trc_valid(s_trc_valid),
      .s_trc_ready(gold_s_trc_ready),
      .s_trc_data(s_trc_data),
      .s_trc_last(s_trc_last),
      .s_reg_valid(s_reg_valid),
      .s_reg_write(s_reg_write),
      .s_reg_addr(s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_ready(gold_s_reg_ready),
      .s_reg_rdata(gold_s_reg_rdata),
      .s_reg_error(gold_s_reg_error),
      .irq_event(gold_irq_event),
      .rec_drop_items(gold_rec_drop_items),
      .m_axi_awid(gold_m_axi_awid),
      .m_axi_awaddr(gold_m_axi_awaddr),
      .m_axi_awlen(gold_m_axi_awlen),
      .m_axi_awsize(gold_m_axi_awsize),
      .m_axi_awburst(gold_m_axi_awburst),
      .m_axi_awlock(gold_m_axi_awlock),
      .m_axi_awcache(gold_m_axi_awcache),
      .m_axi_awprot(gold_m_axi_awprot),
      .m_axi_awqos(gold_m_axi_awqos),
      .m_axi_awvalid(gold_m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(gold_m_axi_wdata),
      .m_axi_wstrb(gold_m_axi_wstrb),
      .m_axi_wlast(gold_m_axi_wlast),
      .m_axi_wvalid(gold_m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(gold_m_axi_bready)
  );

  kp_dma_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .s_rec_valid(s_rec_valid),
      .s_rec_ready(gate_s_rec_ready),
      .s_rec_data(s_rec_data),
      .s_trc_valid(s_trc_valid),
      .s_trc_ready(gate_s_trc_ready),
      .s_trc_data(s_trc_data),
      .s_trc_last(s_trc_last),
      .s_reg_valid(s_reg_valid),
      .s_reg_write(s_reg_write),
      .s_reg_addr(s_reg_addr),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_ready(gate_s_reg_ready),
      .s_reg_rdata(gate_s_reg_rdata),
      .s_reg_error(gate_s_reg_error),
      .irq_event(gate_irq_event),
      .rec_drop_items(gate_rec_drop_items),
      .m_axi_awid(gate_m_axi_awid),
      .m_axi_awaddr(gate_m_axi_awaddr),
      .m_axi_awlen(gate_m_axi_awlen),
      .m_axi_awsize(gate_m_axi_awsize),
      .m_axi_awburst(gate_m_axi_awburst),
      .m_axi_awlock(gate_m_axi_awlock),
      .m_axi_awcache(gate_m_axi_awcache),
      .m_axi_awprot(gate_m_axi_awprot),
      .m_axi_awqos(gate_m_axi_awqos),
      .m_axi_awvalid(gate_m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(gate_m_axi_wdata),
      .m_axi_wstrb(gate_m_axi_wstrb),
      .m_axi_wlast(gate_m_axi_wlast),
      .m_axi_wvalid(gate_m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(gate_m_axi_bready)
  );

  // Outputs agree in every cycle after the first
  always @(*) begin
    if (started) begin
      assert (gold_s_rec_ready == gate_s_rec_ready);
      assert (gold_s_trc_ready == gate_s_trc_ready);
      assert (gold_s_reg_ready == gate_s_reg_ready);
      assert (gold_s_reg_rdata == gate_s_reg_rdata);
      assert (gold_s_reg_error == gate_s_reg_error);
      assert (gold_irq_event == gate_irq_event);
      assert (gold_rec_drop_items == gate_rec_drop_items);
      assert (gold_m_axi_awid == gate_m_axi_awid);
      assert (gold_m_axi_awaddr == gate_m_axi_awaddr);
      assert (gold_m_axi_awlen == gate_m_axi_awlen);
      assert (gold_m_axi_awsize == gate_m_axi_awsize);
      assert (gold_m_axi_awburst == gate_m_axi_awburst);
      assert (gold_m_axi_awlock == gate_m_axi_awlock);
      assert (gold_m_axi_awcache == gate_m_axi_awcache);
      assert (gold_m_axi_awprot == gate_m_axi_awprot);
      assert (gold_m_axi_awqos == gate_m_axi_awqos);
      assert (gold_m_axi_awvalid == gate_m_axi_awvalid);
      assert (gold_m_axi_wdata == gate_m_axi_wdata);
      assert (gold_m_axi_wstrb == gate_m_axi_wstrb);
      assert (gold_m_axi_wlast == gate_m_axi_wlast);
      assert (gold_m_axi_wvalid == gate_m_axi_wvalid);
      assert (gold_m_axi_bready == gate_m_axi_bready);
    end
  end

  // Both copies power up in one state, and every register but the changed
  // ones agrees from then on. The list is written for each row from the
  // registers of the unit.
  `include "miter_state.svh"

endmodule
