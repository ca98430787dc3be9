// Bound checker for the AXI4 write master of kp_dma
`include "kp_defs.vh"

module kp_axi_checker #(
    parameter ID_W       = 4,
    parameter ADDR_W     = 40,
    parameter DATA_W     = 128,
    parameter STRB_W     = 16,
    parameter MAX_BURSTS = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [  ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic [       2:0] m_axi_awsize,
    input logic [       1:0] m_axi_awburst,
    input logic              m_axi_awlock,
    input logic [       3:0] m_axi_awcache,
    input logic [       2:0] m_axi_awprot,
    input logic [       3:0] m_axi_awqos,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [DATA_W-1:0] m_axi_wdata,
    input logic [STRB_W-1:0] m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic [  ID_W-1:0] m_axi_bid,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready
);

  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam NUM_IDS = 1 << ID_W;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [7:0] len_queue[QUEUE_DEPTH];
  logic [QUEUE_W:0] queue_write;
  logic [QUEUE_W:0] queue_read;
  logic [7:0] beat;
  logic [7:0] current_len;
  logic queue_empty;
  logic [4:0] outstanding[NUM_IDS];
  logic [6:0] outstanding_total;
  logic [12:0] burst_end;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_fire      = m_axi_wvalid && m_axi_wready;
  assign b_fire      = m_axi_bvalid && m_axi_bready;
  assign queue_empty = queue_write == queue_read;
  assign current_len = len_queue[queue_read[QUEUE_W-1:0]];
  assign burst_end   = 13'(m_axi_awaddr[7:0]) + 13'({m_axi_awlen, 4'd0}) + 13'd16;

  // Burst lengths in address order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      beat        <= '0;
    end else begin
      if (aw_fire) begin
        len_queue[queue_write[QUEUE_W-1:0]] <= m_axi_awlen;
        queue_write <= queue_write + 1'b1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          beat       <= '0;
          queue_read <= queue_read + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  // Bursts in flight per ID; a response for an ID with none is a stray
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        outstanding[id] <= '0;
      end
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        outstanding[id] <= outstanding[id] +
            5'(aw_fire && (m_axi_awid == ID_W'(id))) -
            5'(b_fire && (m_axi_bid == ID_W'(id)) && (outstanding[id] != '0));
      end
    end
  end

  always_comb begin
    outstanding_total = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      outstanding_total = outstanding_total + 7'(outstanding[id]);
    end
  end

  // Reset
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet : assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshake stability
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awlock
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ) && $stable(
      m_axi_awqos
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Fixed address attributes
  a_aw_attributes :
  assert property (m_axi_awvalid |->
      m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0);
  a_aw_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0);
  a_aw_length :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_aw_no_256_crossing :
  assert property (m_axi_awvalid |-> burst_end <= 13'd256);
  a_w_strobes :
  assert property (m_axi_wvalid |-> &m_axi_wstrb);

  // Write data follow their address, and wlast marks exactly the last beat
  a_w_after_aw :
  assert property (m_axi_wvalid |-> !queue_empty);
  a_w_last_exact :
  assert property (w_fire && !queue_empty |-> m_axi_wlast == (beat == current_len));
  a_queue_bound :
  assert property ((queue_write - queue_read) <= (QUEUE_W + 1)'(QUEUE_DEPTH));

  // Bursts in flight
  a_max_bursts :
  assert property (outstanding_total <= 7'(MAX_BURSTS));

endmodule

bind kp_dma kp_axi_checker #(
    .ID_W      (`KP_AXI_ID_W),
    .ADDR_W    (`KP_AXI_ADDR_W),
    .DATA_W    (`KP_AXI_DATA_W),
    .STRB_W    (`KP_AXI_STRB_W),
    .MAX_BURSTS(`KP_MAX_OUTSTANDING)
) u_axi_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
