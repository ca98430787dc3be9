// Record ring head and burst order, as concurrent SVA
`include "kp_defs.vh"

module kp_dma_order_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic [  `KP_AXI_ID_W-1:0] awid,
    input logic [`KP_AXI_ADDR_W-1:0] awaddr,
    input logic [               7:0] awlen,
    input logic                      awvalid,
    input logic                      awready,
    input logic [  `KP_AXI_ID_W-1:0] bid,
    input logic [               1:0] bresp,
    input logic                      bvalid,
    input logic [              31:0] base,
    input logic [              16:0] segments,
    input logic [              18:0] head,
    input logic [              18:0] tail,
    input logic                      stopped,
    input logic                      layout_write,
    input logic                      restart
);

  localparam OFFSET_W = 19;
  localparam QUEUE_W = 4;

  // Record-ring bursts in flight, in issue order, each kept as the slot after
  // its last record
  logic [OFFSET_W-1:0] queue[2**QUEUE_W];
  logic [QUEUE_W-1:0] issued;
  logic [QUEUE_W-1:0] answered;
  logic [OFFSET_W-1:0] next_start;
  logic [OFFSET_W:0] ring_slots;
  logic [`KP_AXI_ADDR_W-1:0] offset_bytes;
  logic [OFFSET_W-1:0] start;
  logic [OFFSET_W:0] slots;
  logic [OFFSET_W:0] reach;
  logic [OFFSET_W-1:0] burst_end;
  logic aw_record;
  logic b_record;
  logic okay;

  // Slots from one offset forward to another, round the ring
  function automatic logic [OFFSET_W:0] ahead(logic [OFFSET_W-1:0] from, logic [OFFSET_W-1:0] to);
    return (to >= from) ? {1'b0, to} - {1'b0, from} : {1'b0, to} + ring_slots - {1'b0, from};
  endfunction

  assign ring_slots = {segments, 3'd0};
  assign offset_bytes = awaddr - {base, 8'h00};
  assign start = offset_bytes[OFFSET_W+4:5];
  assign slots = (OFFSET_W + 1)'(awlen[4:1]) + 1'b1;
  assign reach = {1'b0, start} + slots;
  assign burst_end = OFFSET_W'((reach >= ring_slots) ? reach - ring_slots : reach);
  assign aw_record = awvalid && awready && (awid == `KP_AXI_ID_RECORD);
  assign b_record = bvalid && (bid == `KP_AXI_ID_RECORD) && (issued != answered);
  assign okay = b_record && !bresp[1] && !stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued     <= '0;
      answered   <= '0;
      next_start <= '0;
    end else begin
      if (aw_record) begin
        queue[issued] <= burst_end;
        issued <= issued + 1'b1;
      end
      if (b_record) answered <= answered + 1'b1;
      if (layout_write) begin
        next_start <= '0;
      end else if (restart) begin
        next_start <= head;
      end else if (aw_record) begin
        next_start <= burst_end;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The head moves only on an OKAY response, to the end of the oldest burst
  a_head_on_okay :
  assert property (okay |=> head == $past(queue[answered]));
  a_head_holds :
  assert property (!okay && !layout_write |=> head == $past(head));

  // Each burst starts where the last one ended, after the head, and stops
  // one slot short of the tail
  a_burst_contiguous :
  assert property (aw_record |-> start == next_start);
  a_burst_inside :
  assert property (aw_record |-> offset_bytes[4:0] == 5'd0 && {1'b0, start} < ring_slots &&
      offset_bytes[`KP_AXI_ADDR_W-1:OFFSET_W+5] == '0);
  a_burst_after_head :
  assert property (aw_record |-> ahead(tail, start) >= ahead(tail, head));
  a_burst_room :
  assert property (aw_record |-> ahead(tail, start) + slots < ring_slots);
  a_in_flight :
  assert property (QUEUE_W'(issued - answered) <= QUEUE_W'(`KP_MAX_OUTSTANDING));

  c_wrap :
  cover property (okay ##1 head < $past(head));
  c_restart :
  cover property (restart);

endmodule

bind kp_dma kp_dma_order_sva u_kp_dma_order_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .awid        (m_axi_awid),
    .awaddr      (m_axi_awaddr),
    .awlen       (m_axi_awlen),
    .awvalid     (m_axi_awvalid),
    .awready     (m_axi_awready),
    .bid         (m_axi_bid),
    .bresp       (m_axi_bresp),
    .bvalid      (m_axi_bvalid),
    .base        (g_ring[0].u_ring.base_reg),
    .segments    (g_ring[0].u_ring.segments_reg),
    .head        (g_ring[0].u_ring.head_reg),
    .tail        (g_ring[0].u_ring.tail_reg),
    .stopped     (g_ring[0].u_ring.stopped_reg),
    .layout_write(g_ring[0].u_ring.zero_now),
    .restart     (g_ring[0].u_ring.enable_now && g_ring[0].u_ring.stopped_reg)
);
