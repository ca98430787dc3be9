// Bound checker: a ring's record counts and the drop total it hands on
module kp_dma_ring_count_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
    input logic        s_ready,
    input logic        s_end,
    input logic        idle,
    input logic [ 7:0] drop_items,
    input logic        irq_drop,
    input logic [31:0] written_count,
    input logic [31:0] drop_full_count,
    input logic [31:0] drop_error_count,
    input logic [31:0] drop_disabled_count
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  logic [33:0] drop_sum;
  logic [33:0] settled_sum;
  logic [33:0] offered;
  logic        saturated;

  // Items whose last slot the ring took, counted here from its port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= '0;
    end else if (s_valid && s_ready && s_end) begin
      offered <= offered + 34'd1;
    end
  end

  assign drop_sum = 34'(drop_full_count) + 34'(drop_error_count) + 34'(drop_disabled_count);
  assign settled_sum = drop_sum + 34'(written_count);
  assign saturated = (written_count == COUNT_MAX) || (drop_full_count == COUNT_MAX) ||
      (drop_error_count == COUNT_MAX) || (drop_disabled_count == COUNT_MAX);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The drop total of a cycle is what the three drop counters take from it,
  // one edge later in the counters
  a_drop_total :
  assert property (!saturated |=> saturated || drop_sum == $past(
      drop_sum
  ) + 34'($past(
      drop_items
  )));
  a_drop_event :
  assert property (irq_drop == (drop_items != 8'd0));

  // Once the ring is idle, every item it took has been written or dropped.
  // The counters lag their decisions by two edges, so the comparison is made
  // in the cycle after idle against the items taken up to the cycle before.
  a_records_balance :
  assert property (idle |=> saturated || settled_sum == $past(offered));

  c_drop_total :
  cover property (drop_items > 8'd1);
  c_records_balance :
  cover property (idle && (written_count != 32'd0) && (drop_sum != 34'd0));

endmodule

bind kp_dma_ring kp_dma_ring_count_checker u_dma_ring_count_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_valid            (s_valid),
    .s_ready            (s_ready),
    .s_end              (s_end),
    .idle               (idle),
    .drop_items         (drop_items),
    .irq_drop           (irq_drop),
    .written_count      (written_count),
    .drop_full_count    (drop_full_count),
    .drop_error_count   (drop_error_count),
    .drop_disabled_count(drop_disabled_count)
);
