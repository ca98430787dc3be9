// Reorder buffer
//
// Closing slots are admitted one a cycle, in close order, into a ring of DEPTH
// entries with the payload in a two-port RAM and the status in flops, and an
// event that finds the ring full is dropped. A slot completes once its
// admission is resolved and its forest, shift and late results are in. The
// completion writes the class and late fields into the entry named by the
// slot-to-entry map and releases the slot. Complete entries retire in order,
// at most one record every two cycles. Every event also leaves on the
// admission tap the cycle after its pick, whether admitted or dropped.
`include "kp_defs.vh"

module kp_rob #(
    parameter DEPTH     = 64,
    parameter NUM_SLOTS = `KP_NUM_SLOTS,
    parameter COUNT_W   = $clog2(DEPTH) + 1,
    parameter CH_IDX_W  = $clog2(NUM_SLOTS / `KP_SLOTS_PER_CH)
) (
    input wire clk,
    input wire rst_n,

    // Slots
    input  wire [                NUM_SLOTS-1:0] slot_close,
    input  wire [                NUM_SLOTS-1:0] slot_gate_end,
    input  wire [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input  wire [     NUM_SLOTS*`KP_META_W-1:0] slot_meta,
    output wire [                NUM_SLOTS-1:0] slot_release,

    // Forest
    input wire [            NUM_SLOTS-1:0] tree_done,
    input wire [NUM_SLOTS*`KP_CLASS_W-1:0] tree_class,
    input wire [          NUM_SLOTS*2-1:0] tree_reason,
    input wire [            NUM_SLOTS-1:0] tree_bank,

    // Class-affecting shift verdict and late fields
    input wire [           NUM_SLOTS-1:0] shift_valid,
    input wire [           NUM_SLOTS-1:0] shift_reject,
    input wire [           NUM_SLOTS-1:0] late_valid,
    input wire [NUM_SLOTS*`KP_LATE_W-1:0] slot_late,

    // Retire stream
    output wire                 m_rec_valid,
    input  wire                 m_rec_ready,
    output wire [`KP_REC_W-1:0] m_rec_data,

    // Admission tap
    output wire                       adm_valid,
    output wire [       CH_IDX_W-1:0] adm_channel,
    output wire                       adm_led,
    output wire [`KP_LED_REASONS-1:0] adm_reasons,
    output wire                       adm_recovered,
    output wire [     `KP_FEAT_W-1:0] adm_total,

    // Statistics
    output wire [NUM_SLOTS/`KP_SLOTS_PER_CH-1:0] drop,
    output wire [                   COUNT_W-1:0] occupancy,
    output wire [                           7:0] class_latency_max,
    input  wire                                  class_latency_clear
);

  localparam NUM_CH = NUM_SLOTS / `KP_SLOTS_PER_CH;
  localparam SLOT_IDX_W = $clog2(NUM_SLOTS);
  localparam ENTRY_IDX_W = $clog2(DEPTH);
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [ENTRY_IDX_W-1:0] ENTRY_ONE = 1;
  localparam [`KP_REC_SEQ_W-1:0] SEQ_ONE = 1;
  // Reasons found after close: SHIFT, FOREST and TABLE
  localparam LATE_REASON_W = 3;
  localparam STATUS_W = `KP_CLASS_W + LATE_REASON_W + `KP_LATE_W;

  integer                     slot;
  integer                     entry;
  integer                     channel;

  // Admission
  wire                        pick_valid;
  wire    [    NUM_SLOTS-1:0] pick_onehot;
  wire    [    `KP_REC_W-1:0] payload;
  wire                        full;
  wire                        admit;
  wire                        admit_drop;
  reg                         write_valid_reg;
  reg     [  ENTRY_IDX_W-1:0] write_entry_reg;
  reg     [       NUM_CH-1:0] drop_reg;
  reg                         tap_valid_reg;

  // Slot state
  reg     [    NUM_SLOTS-1:0] resolved_reg;
  reg     [    NUM_SLOTS-1:0] mapped_reg;
  reg     [    NUM_SLOTS-1:0] busy_reg;
  reg     [  ENTRY_IDX_W-1:0] map_reg             [0:NUM_SLOTS-1];

  // Completion
  wire    [    NUM_SLOTS-1:0] complete_request;
  reg     [    NUM_SLOTS-1:0] results_reg;
  wire    [    NUM_SLOTS-1:0] upper_request;
  wire    [    NUM_SLOTS-1:0] upper_grant;
  wire    [    NUM_SLOTS-1:0] upper_below;
  wire                        upper_any;
  wire    [    NUM_SLOTS-1:0] all_grant;
  wire    [    NUM_SLOTS-1:0] all_below;
  wire                        complete_any;
  wire    [    NUM_SLOTS-1:0] complete_grant;
  wire    [   SLOT_IDX_W-1:0] unused_upper_index;
  wire    [   SLOT_IDX_W-1:0] unused_all_index;
  reg     [    NUM_SLOTS-1:0] priority_reg;
  reg                         gather_valid_reg;
  reg     [    NUM_SLOTS-1:0] gather_onehot_reg;
  reg     [  ENTRY_IDX_W-1:0] gather_entry;
  reg                         gather_mapped;
  reg     [  `KP_CLASS_W-1:0] gather_class;
  reg     [              1:0] gather_tree_reason;
  reg                         gather_shift_reject;
  reg     [ `KP_REASON_W-1:0] gather_close_reason;
  reg                         gather_led;
  wire                        gather_cancel;
  reg     [   `KP_LATE_W-1:0] gather_late;
  wire    [LATE_REASON_W-1:0] gather_late_reason;
  wire                        gather_reject;
  reg                         finish_valid_reg;
  reg     [    NUM_SLOTS-1:0] finish_onehot_reg;
  reg                         finish_mapped_reg;
  reg     [  ENTRY_IDX_W-1:0] finish_entry_reg;
  reg     [     STATUS_W-1:0] finish_status_reg;
  wire                        finish_write;
  reg     [    NUM_SLOTS-1:0] release_reg;

  // Entries
  reg     [        DEPTH-1:0] complete_reg;
  reg     [     STATUS_W-1:0] status_reg          [    0:DEPTH-1];
  reg     [  ENTRY_IDX_W-1:0] tail_reg;
  reg     [  ENTRY_IDX_W-1:0] read_reg;
  reg     [      COUNT_W-1:0] occupancy_reg;

  // Retire
  wire                        issue;
  wire                        move;
  wire                        retire;
  wire    [    `KP_REC_W-1:0] ram_data;
  reg                         ram_hold_reg;
  reg     [     STATUS_W-1:0] ram_status_reg;
  wire    [  `KP_CLASS_W-1:0] ram_class;
  wire    [LATE_REASON_W-1:0] ram_late_reason;
  wire    [   `KP_LATE_W-1:0] ram_late;
  reg     [    `KP_REC_W-1:0] record_next;
  reg     [    `KP_REC_W-1:0] record_reg;
  reg                         record_valid_reg;
  reg     [`KP_REC_SEQ_W-1:0] sequence_reg;

  generate
    if (COUNT_W != $clog2(DEPTH) + 1) begin : g_bad_count_w
      // COUNT_W is derived and must not be overridden
      kp_rob_count_width_mismatch u_error ();
    end
    if (CH_IDX_W != $clog2(NUM_SLOTS / `KP_SLOTS_PER_CH)) begin : g_bad_ch_idx_w
      kp_rob_channel_width_mismatch u_error ();
    end
    if ((DEPTH < 2) || (DEPTH != (1 << ENTRY_IDX_W))) begin : g_bad_depth
      kp_rob_depth_not_power_of_two u_error ();
    end
    // The close queue holds NUM_SLOTS masks, and a channel index needs a bit
    if ((NUM_SLOTS < 4) || (NUM_SLOTS != (1 << SLOT_IDX_W))) begin : g_bad_slots
      kp_rob_slots_not_power_of_two u_error ();
    end
  endgenerate

  // Admission
  kp_rob_admit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_admit (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_close (slot_close),
      .slot_feat  (slot_feat),
      .slot_meta  (slot_meta),
      .tree_bank  (tree_bank),
      .pick_valid (pick_valid),
      .pick_onehot(pick_onehot),
      .payload    (payload)
  );

  assign full       = (occupancy_reg == COUNT_FULL);
  assign admit      = pick_valid && !full;
  assign admit_drop = pick_valid && full;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      write_entry_reg <= {ENTRY_IDX_W{1'b0}};
      tail_reg        <= {ENTRY_IDX_W{1'b0}};
      drop_reg        <= {NUM_CH{1'b0}};
      tap_valid_reg   <= 1'b0;
    end else begin
      write_valid_reg <= admit;
      tap_valid_reg   <= pick_valid;
      write_entry_reg <= tail_reg;
      if (admit) begin
        tail_reg <= tail_reg + ENTRY_ONE;
      end
      for (channel = 0; channel < NUM_CH; channel = channel + 1) begin
        drop_reg[channel] <= admit_drop &&
            (|pick_onehot[channel*`KP_SLOTS_PER_CH+:`KP_SLOTS_PER_CH]);
      end
    end
  end

  // Slot state and the slot-to-entry map. A slot leaves every state the
  // cycle its release is registered, so it is never picked twice.
  always @(posedge clk) begin
    if (!rst_n) begin
      resolved_reg <= {NUM_SLOTS{1'b0}};
      mapped_reg   <= {NUM_SLOTS{1'b0}};
      busy_reg     <= {NUM_SLOTS{1'b0}};
    end else begin
      resolved_reg <= (resolved_reg | (pick_onehot & {NUM_SLOTS{pick_valid}})) &
          ~(finish_onehot_reg & {NUM_SLOTS{finish_valid_reg}});
      mapped_reg <= (mapped_reg | (pick_onehot & {NUM_SLOTS{admit}})) &
          ~(finish_onehot_reg & {NUM_SLOTS{finish_valid_reg}});
      busy_reg <= (busy_reg | complete_grant) & ~(finish_onehot_reg &{NUM_SLOTS{finish_valid_reg}});
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (admit && pick_onehot[slot]) begin
        map_reg[slot] <= tail_reg;
      end
    end
  end

  // The results are levels held until release, so we can take them a cycle
  // late and keep the input ports off the pick
  always @(posedge clk) begin
    if (!rst_n) begin
      results_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      results_reg <= tree_done & shift_valid & late_valid;
    end
  end

  // Completion pick, round robin: the slots above the last one picked go
  // first, so a slot waits for at most NUM_SLOTS - 1 others
  assign complete_request = resolved_reg & results_reg & ~busy_reg;
  assign upper_request = complete_request & priority_reg;

  kp_rob_lowest #(
      .WIDTH(NUM_SLOTS)
  ) u_upper_pick (
      .request(upper_request),
      .grant  (upper_grant),
      .below  (upper_below),
      .index  (unused_upper_index),
      .any    (upper_any)
  );

  kp_rob_lowest #(
      .WIDTH(NUM_SLOTS)
  ) u_all_pick (
      .request(complete_request),
      .grant  (all_grant),
      .below  (all_below),
      .index  (unused_all_index),
      .any    (complete_any)
  );

  assign complete_grant = upper_any ? upper_grant : all_grant;

  // The requests below a bit are in exactly when the grant is below it
  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {NUM_SLOTS{1'b0}};
    end else if (complete_any) begin
      priority_reg <= upper_any ? upper_below : all_below;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_valid_reg  <= 1'b0;
      gather_onehot_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      gather_valid_reg  <= complete_any;
      gather_onehot_reg <= complete_grant;
    end
  end

  // Gather the picked slot's results
  always @(*) begin
    gather_entry        = {ENTRY_IDX_W{1'b0}};
    gather_mapped       = 1'b0;
    gather_class        = {`KP_CLASS_W{1'b0}};
    gather_tree_reason  = 2'b00;
    gather_shift_reject = 1'b0;
    gather_close_reason = {`KP_REASON_W{1'b0}};
    gather_led          = 1'b0;
    gather_late         = {`KP_LATE_W{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (gather_onehot_reg[slot]) begin
        gather_entry = gather_entry | map_reg[slot];
        gather_mapped = gather_mapped | mapped_reg[slot];
        gather_class = gather_class | tree_class[slot*`KP_CLASS_W+:`KP_CLASS_W];
        gather_tree_reason = gather_tree_reason | tree_reason[slot*2+:2];
        gather_shift_reject = gather_shift_reject | shift_reject[slot];
        gather_close_reason = gather_close_reason |
            slot_meta[slot*`KP_META_W+`KP_META_REASON_LSB+:`KP_REASON_W];
        gather_led = gather_led | slot_meta[slot*`KP_META_W+`KP_META_LED];
        gather_late = gather_late | slot_late[slot*`KP_LATE_W+:`KP_LATE_W];
      end
    end
  end

  // A close-time reject or an LED event cancels the forest, and a forest
  // that ended before close must not report FOREST or TABLE either. An LED
  // event is REJECT whatever its reasons.
  assign gather_cancel = (|gather_close_reason) || gather_led;
  assign gather_late_reason = {gather_tree_reason & {2{~gather_cancel}}, gather_shift_reject};
  assign gather_reject = gather_cancel || (|gather_late_reason);

  always @(posedge clk) begin
    if (!rst_n) begin
      finish_valid_reg  <= 1'b0;
      finish_onehot_reg <= {NUM_SLOTS{1'b0}};
      finish_mapped_reg <= 1'b0;
      release_reg       <= {NUM_SLOTS{1'b0}};
    end else begin
      finish_valid_reg  <= gather_valid_reg;
      finish_onehot_reg <= gather_onehot_reg;
      finish_mapped_reg <= gather_valid_reg && gather_mapped;
      release_reg       <= finish_onehot_reg & {NUM_SLOTS{finish_valid_reg}};
    end
  end

  always @(posedge clk) begin
    finish_entry_reg <= gather_entry;
    finish_status_reg <= {
      gather_reject ? `KP_CLASS_REJECT : gather_class, gather_late_reason, gather_late
    };
  end

  // Entry status. A dropped event's results are discarded here.
  assign finish_write = finish_valid_reg && finish_mapped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg <= {DEPTH{1'b0}};
    end else begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (finish_write && finish_entry_reg == entry[ENTRY_IDX_W-1:0]) begin
          complete_reg[entry] <= 1'b1;
        end else if (issue && read_reg == entry[ENTRY_IDX_W-1:0]) begin
          complete_reg[entry] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (finish_write && finish_entry_reg == entry[ENTRY_IDX_W-1:0]) begin
        status_reg[entry] <= finish_status_reg;
      end
    end
  end

  // Payload memory. The completion of an entry trails its write by at least
  // three cycles, so a read never meets the write of its own address.
  kp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(`KP_REC_W)
  ) u_payload (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr(read_reg),
      .rd_data(ram_data),
      .wr_en  (write_valid_reg),
      .wr_addr(write_entry_reg),
      .wr_data(payload)
  );

  // Retire. The RAM output holds a read record until it moves into the
  // output register, and a record moves only into an empty output register,
  // so two records are always at least two cycles apart.
  assign move = ram_hold_reg && !record_valid_reg;
  assign issue = complete_reg[read_reg] && (!ram_hold_reg || move);
  assign retire = record_valid_reg && m_rec_ready;

  assign {ram_class, ram_late_reason, ram_late} = ram_status_reg;

  always @(*) begin
    record_next = ram_data;
    record_next[`KP_REC_CLASS_LSB+:`KP_CLASS_W] = ram_class;
    record_next[`KP_REC_CAPTURED] = ram_late[`KP_LATE_CAPTURED];
    record_next[`KP_REC_VETO] = ram_late[`KP_LATE_VETO];
    record_next[`KP_REC_PU_POST] = ram_late[`KP_LATE_PU_POST];
    record_next[`KP_REC_MULT_LSB+:`KP_LATE_MULT_W] = ram_late[`KP_LATE_MULT_LSB+:`KP_LATE_MULT_W];
    record_next[`KP_REC_REASON_LSB+`KP_REASON_SHIFT+:LATE_REASON_W] =
        ram_data[`KP_REC_REASON_LSB+`KP_REASON_SHIFT+:LATE_REASON_W] | ram_late_reason;
    record_next[`KP_REC_SHIFT_LSB+:`KP_LATE_SHIFT_W] =
        ram_late[`KP_LATE_SHIFT_LSB+:`KP_LATE_SHIFT_W];
    record_next[`KP_REC_SEQ_LSB+:`KP_REC_SEQ_W] = sequence_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg         <= {ENTRY_IDX_W{1'b0}};
      occupancy_reg    <= {COUNT_W{1'b0}};
      ram_hold_reg     <= 1'b0;
      record_valid_reg <= 1'b0;
      sequence_reg     <= {`KP_REC_SEQ_W{1'b0}};
    end else begin
      if (issue) begin
        read_reg <= read_reg + ENTRY_ONE;
      end
      if (retire) begin
        sequence_reg <= sequence_reg + SEQ_ONE;
      end
      if (admit && !retire) begin
        occupancy_reg <= occupancy_reg + COUNT_ONE;
      end else if (retire && !admit) begin
        occupancy_reg <= occupancy_reg - COUNT_ONE;
      end
      ram_hold_reg     <= issue || (ram_hold_reg && !move);
      record_valid_reg <= move || (record_valid_reg && !m_rec_ready);
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ram_status_reg <= status_reg[read_reg];
    end
    if (move) begin
      record_reg <= record_next;
    end
  end

  // Statistics
  kp_rob_latency #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_latency (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_gate_end(slot_gate_end),
      .tree_done    (tree_done),
      .shift_valid  (shift_valid),
      .clear        (class_latency_clear),
      .latency_max  (class_latency_max)
  );

  // Admission tap, from the payload of the event picked a cycle ago
  assign adm_valid     = tap_valid_reg;
  assign adm_channel   = payload[`KP_REC_CH_LSB+:CH_IDX_W];
  assign adm_led       = payload[`KP_REC_LED];
  assign adm_reasons   = payload[`KP_REC_REASON_LSB+:`KP_LED_REASONS];
  assign adm_recovered = payload[`KP_REC_RECOVERED];
  assign adm_total     = payload[`KP_REC_TOTAL_LSB+:`KP_FEAT_W];

  assign slot_release  = release_reg;
  assign m_rec_valid   = record_valid_reg;
  assign m_rec_data    = record_reg;
  assign drop          = drop_reg;
  assign occupancy     = occupancy_reg;

endmodule
