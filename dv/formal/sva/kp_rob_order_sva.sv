// Reorder buffer order and exactly-once retire, as concurrent SVA
`include "kp_defs.vh"

module kp_rob_order_sva #(
    parameter DEPTH     = 64,
    parameter NUM_SLOTS = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [           NUM_SLOTS-1:0] slot_close,
    input logic [NUM_SLOTS*`KP_META_W-1:0] slot_meta,
    input logic [           NUM_SLOTS-1:0] slot_release,
    input logic                            pick_valid,
    input logic [           NUM_SLOTS-1:0] pick_onehot,
    input logic                            full,
    input logic                            m_rec_valid,
    input logic                            m_rec_ready,
    input logic [          `KP_REC_W-1:0] m_rec_data
);

  localparam SLOT_IDX_W = $clog2(NUM_SLOTS);
  localparam CH_W = SLOT_IDX_W - 1;
  // An event is known by its timestamp and channel
  localparam TAG_W = `KP_TIME_W + CH_W;
  localparam POINTER_W = 16;

  // Close order of every event, then admission order of the admitted ones
  logic [SLOT_IDX_W-1:0] closed_slot[2**POINTER_W];
  logic [POINTER_W-1:0] closed_head;
  logic [POINTER_W-1:0] closed_tail;
  logic [TAG_W-1:0] admitted_tag[2**POINTER_W];
  logic [POINTER_W-1:0] admitted_head;
  logic [POINTER_W-1:0] admitted_tail;
  logic [NUM_SLOTS-1:0] waiting;
  logic [SLOT_IDX_W-1:0] pick_slot;
  logic [TAG_W-1:0] pick_tag;
  logic [TAG_W-1:0] record_tag;
  logic retire;

  assign retire = m_rec_valid && m_rec_ready;
  assign record_tag = {m_rec_data[`KP_REC_CH_LSB+:CH_W], m_rec_data[`KP_REC_TIME_LSB+:`KP_TIME_W]};

  always_comb begin
    pick_slot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pick_onehot[slot]) pick_slot = SLOT_IDX_W'(unsigned'(slot));
    end
    pick_tag = {pick_slot[SLOT_IDX_W-1:1],
                slot_meta[pick_slot*`KP_META_W+`KP_META_TIME_LSB+:`KP_TIME_W]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_head   <= '0;
      closed_tail   <= '0;
      admitted_head <= '0;
      admitted_tail <= '0;
      waiting       <= '0;
    end else begin
      // Same-cycle closes queue lowest slot first
      automatic logic [POINTER_W-1:0] tail = closed_tail;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_close[slot]) begin
          closed_slot[tail] <= SLOT_IDX_W'(unsigned'(slot));
          tail = tail + 1'b1;
        end
      end
      closed_tail <= tail;
      waiting <= (waiting | slot_close) & ~(pick_onehot & {NUM_SLOTS{pick_valid}});
      if (pick_valid) begin
        closed_head <= closed_head + 1'b1;
        if (!full) begin
          admitted_tag[admitted_tail] <= pick_tag;
          admitted_tail <= admitted_tail + 1'b1;
        end
      end
      if (retire) admitted_head <= admitted_head + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Admission takes the oldest close, once
  a_pick_in_close_order :
  assert property (pick_valid |-> (closed_head != closed_tail) &&
                   pick_onehot == (NUM_SLOTS'(1) << closed_slot[closed_head]));
  a_pick_waiting :
  assert property (pick_valid |-> (pick_onehot & ~waiting) == '0);

  // Records leave in admission order, each exactly once, none that was dropped
  a_retire_admitted :
  assert property (retire |-> admitted_head != admitted_tail);
  a_retire_in_order :
  assert property (retire |-> record_tag == admitted_tag[admitted_head]);

endmodule

bind kp_rob kp_rob_order_sva #(
    .DEPTH    (DEPTH),
    .NUM_SLOTS(NUM_SLOTS)
) u_kp_rob_order_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_close  (slot_close),
    .slot_meta   (slot_meta),
    .slot_release(slot_release),
    .pick_valid  (pick_valid),
    .pick_onehot (pick_onehot),
    .full        (full),
    .m_rec_valid (m_rec_valid),
    .m_rec_ready (m_rec_ready),
    .m_rec_data  (m_rec_data)
);
