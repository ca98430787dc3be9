// Proof harness for kp_rob: two marked events retire in close order, each once
`include "kp_defs.vh"

module kp_rob_proof #(
    parameter DEPTH     = 2,
    parameter NUM_SLOTS = 4
) (
    input wire clk,

    // Free inputs
    input wire                            rst_n,
    input wire [           NUM_SLOTS-1:0] open_request,
    input wire [           NUM_SLOTS-1:0] close_request,
    input wire [           NUM_SLOTS-1:0] done_request,
    input wire [           NUM_SLOTS-1:0] shift_request,
    input wire [           NUM_SLOTS-1:0] late_request,
    input wire [         `KP_CLASS_W-1:0] class_value,
    input wire [                     1:0] reason_value,
    input wire                            reject_value,
    input wire [NUM_SLOTS*`KP_LATE_W-1:0] slot_late,
    input wire [           NUM_SLOTS-1:0] tree_bank,
    input wire                            m_rec_ready,
    input wire [                     1:0] mark_request
);

  localparam NUM_CH = NUM_SLOTS / `KP_SLOTS_PER_CH;
  localparam SLOT_IDX_W = $clog2(NUM_SLOTS);
  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam [2:0] MARK_NONE = 3'd0;
  localparam [2:0] MARK_HELD = 3'd1;
  localparam [2:0] MARK_ADMITTED = 3'd2;
  localparam [2:0] MARK_DROPPED = 3'd3;
  localparam [2:0] MARK_RETIRED = 3'd4;

  integer slot;
  genvar mark;

  // Free constants hold their unknown initial value
  reg [SLOT_IDX_W-1:0] mark_slot[0:1];
  reg started = 1'b0;

  always @(posedge clk) begin
    mark_slot[0] <= mark_slot[0];
    mark_slot[1] <= mark_slot[1];
    started      <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Slots: free, open from the trigger, closed, then freed by the release.
  // Results are levels that hold their values until the release.
  reg [NUM_SLOTS-1:0] open_reg;
  reg [NUM_SLOTS-1:0] closed_reg;
  reg [NUM_SLOTS-1:0] done_reg;
  reg [NUM_SLOTS-1:0] shift_reg;
  reg [NUM_SLOTS-1:0] late_reg;
  reg [`KP_CLASS_W-1:0] class_reg[0:NUM_SLOTS-1];
  reg [1:0] reason_reg[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] reject_reg;
  reg [NUM_SLOTS-1:0] slot_close;
  reg [NUM_SLOTS*`KP_CLASS_W-1:0] tree_class;
  reg [NUM_SLOTS*2-1:0] tree_reason;
  wire [NUM_SLOTS-1:0] slot_release;
  wire [NUM_SLOTS-1:0] slot_held;
  wire [NUM_SLOTS-1:0] done_rise;
  wire [NUM_SLOTS-1:0] shift_rise;

  assign slot_held  = open_reg | closed_reg;
  assign done_rise  = done_request & slot_held & ~done_reg;
  assign shift_rise = shift_request & slot_held & ~shift_reg;

  // Two slots of one channel never close together
  always @(*) begin
    slot_close = close_request & open_reg;
    for (slot = 1; slot < NUM_SLOTS; slot = slot + 2) begin
      slot_close[slot] = slot_close[slot] && !slot_close[slot-1];
    end
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      tree_class[slot*`KP_CLASS_W+:`KP_CLASS_W] = class_reg[slot];
      tree_reason[slot*2+:2] = reason_reg[slot];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg   <= {NUM_SLOTS{1'b0}};
      closed_reg <= {NUM_SLOTS{1'b0}};
      done_reg   <= {NUM_SLOTS{1'b0}};
      shift_reg  <= {NUM_SLOTS{1'b0}};
      late_reg   <= {NUM_SLOTS{1'b0}};
    end else begin
      open_reg   <= (open_reg | (open_request & ~slot_held)) & ~slot_close;
      closed_reg <= (closed_reg | slot_close) & ~slot_release;
      done_reg   <= (done_reg | done_rise) & ~slot_release;
      shift_reg  <= (shift_reg | shift_rise) & ~slot_release;
      late_reg   <= (late_reg | (late_request & slot_held)) & ~slot_release;
    end
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (done_rise[slot]) begin
        class_reg[slot]  <= class_value;
        reason_reg[slot] <= reason_value;
      end
      if (shift_rise[slot]) reject_reg[slot] <= reject_value;
    end
  end

  // Marked events carry TIME bit m in their slot from close to release. The
  // second mark goes to an event that closes after the first.
  reg [2:0] mark_state_reg[0:1];
  reg [1:0] mark_held_reg;
  reg [1:0] mark_close;
  reg [NUM_SLOTS*`KP_META_W-1:0] slot_meta;

  always @(*) begin
    mark_close[0] = (mark_state_reg[0] == MARK_NONE) && mark_request[0] &&
        slot_close[mark_slot[0]];
    mark_close[1] = (mark_state_reg[1] == MARK_NONE) && mark_request[1] &&
        slot_close[mark_slot[1]] && ((mark_state_reg[0] != MARK_NONE) ||
        (mark_close[0] && (mark_slot[0] < mark_slot[1])));
    slot_meta = {NUM_SLOTS * `KP_META_W{1'b0}};
    slot_meta[mark_slot[0]*`KP_META_W+`KP_META_TIME_LSB] = mark_close[0] || mark_held_reg[0];
    slot_meta[mark_slot[1]*`KP_META_W+`KP_META_TIME_LSB+1] = mark_close[1] || mark_held_reg[1];
  end

  // Unit under proof
  wire m_rec_valid;
  wire [`KP_REC_W-1:0] m_rec_data;
  wire [NUM_CH-1:0] drop;
  wire [COUNT_W-1:0] occupancy;
  wire [7:0] class_latency_max;

  kp_rob #(
      .DEPTH    (DEPTH),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_close         (slot_close),
      .slot_gate_end      ({NUM_SLOTS{1'b0}}),
      .slot_feat          ({NUM_SLOTS * `KP_SLOT_FEAT_W{1'b0}}),
      .slot_meta          (slot_meta),
      .slot_release       (slot_release),
      .tree_done          (done_reg),
      .tree_class         (tree_class),
      .tree_reason        (tree_reason),
      .tree_bank          (tree_bank),
      .shift_valid        (shift_reg),
      .shift_reject       (reject_reg),
      .late_valid         (late_reg),
      .slot_late          (slot_late),
      .m_rec_valid        (m_rec_valid),
      .m_rec_ready        (m_rec_ready),
      .m_rec_data         (m_rec_data),
      .drop               (drop),
      .occupancy          (occupancy),
      .class_latency_max  (class_latency_max),
      .class_latency_clear(1'b0)
  );

  // Admission is seen inside: the pick names one slot a cycle
  wire pick_valid = dut.pick_valid;
  wire [NUM_SLOTS-1:0] pick_onehot = dut.pick_onehot;
  wire full = dut.full;
  wire retire = m_rec_valid && m_rec_ready;
  reg [NUM_SLOTS-1:0] picked_reg;
  reg [NUM_CH-1:0] drop_expected_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      picked_reg <= {NUM_SLOTS{1'b0}};
      drop_expected_reg <= {NUM_CH{1'b0}};
    end else begin
      picked_reg <= (picked_reg | (pick_onehot & {NUM_SLOTS{pick_valid}})) & ~slot_release;
      for (slot = 0; slot < NUM_CH; slot = slot + 1) begin
        drop_expected_reg[slot] <= pick_valid && full &&
            (|pick_onehot[slot*`KP_SLOTS_PER_CH+:`KP_SLOTS_PER_CH]);
      end
    end
  end

  generate
    for (mark = 0; mark < 2; mark = mark + 1) begin : g_mark
      wire [SLOT_IDX_W-1:0] mark_at = mark_slot[mark];
      wire picked = pick_valid && pick_onehot[mark_at] && (mark_state_reg[mark] == MARK_HELD);
      wire on_record = m_rec_data[`KP_REC_TIME_LSB+mark];
      wire leaves = retire && on_record;
      reg [`KP_CLASS_W-1:0] class_expected_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          mark_state_reg[mark] <= MARK_NONE;
          mark_held_reg[mark]  <= 1'b0;
        end else begin
          mark_held_reg[mark] <= (mark_close[mark] || mark_held_reg[mark]) &&
              !slot_release[mark_at];
          case (mark_state_reg[mark])
            MARK_NONE: if (mark_close[mark]) mark_state_reg[mark] <= MARK_HELD;
            MARK_HELD: if (picked) mark_state_reg[mark] <= full ? MARK_DROPPED : MARK_ADMITTED;
            MARK_ADMITTED: if (leaves) mark_state_reg[mark] <= MARK_RETIRED;
            default: ;
          endcase
        end
        if (mark_held_reg[mark] && slot_release[mark_at]) begin
          class_expected_reg <= (reason_reg[mark_at] != 0 || reject_reg[mark_at]) ?
              `KP_CLASS_REJECT : class_reg[mark_at];
        end
      end

      always @(posedge clk) begin
        if (started && rst_n) begin
          // Admitted or dropped once, and retired only once after an admission
          assert (!(mark_held_reg[mark] && slot_release[mark_at]) ||
                  (mark_state_reg[mark] == MARK_ADMITTED) ||
                  (mark_state_reg[mark] == MARK_DROPPED) || (mark_state_reg[mark] == MARK_RETIRED));
          assert (!leaves || (mark_state_reg[mark] == MARK_ADMITTED));
          // The record carries the class its own slot gave
          if (leaves) assert (m_rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W] == class_expected_reg);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (started && rst_n) begin
      // A slot is picked only while closed and only once per event
      assert (!pick_valid || ((pick_onehot & ~(closed_reg & ~picked_reg)) == 0));
      assert (!pick_valid || ((pick_onehot & (pick_onehot - 1'b1)) == 0));
      // Drops leave on the dropped event's channel
      assert (drop == drop_expected_reg);
      // Admission in close order
      assert (!g_mark[1].picked || (mark_state_reg[0] != MARK_HELD));
      // Retire in admission order: the second leaves after the first unless that was dropped
      assert (!g_mark[1].leaves || (mark_state_reg[0] == MARK_RETIRED) ||
              (mark_state_reg[0] == MARK_DROPPED));
      // A slot is released only once its event closed and its results are in
      assert ((slot_release & ~(closed_reg & done_reg & shift_reg & late_reg)) == 0);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (g_mark[1].leaves && (mark_state_reg[0] == MARK_RETIRED) && (occupancy > 1));
      cover (g_mark[0].picked && full && (mark_state_reg[1] == MARK_HELD));
      cover (g_mark[0].leaves && (m_rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W] == `KP_CLASS_NEUTRON));
    end
  end

endmodule
