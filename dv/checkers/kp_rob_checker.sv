// Bound checker for kp_rob
`include "kp_defs.vh"

module kp_rob_checker #(
    parameter DEPTH     = 64,
    parameter NUM_SLOTS = 32,
    parameter COUNT_W   = 7,
    parameter REC_W     = 256,
    parameter SEQ_LSB   = 240
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                NUM_SLOTS-1:0] slot_close,
    input logic [NUM_SLOTS*`KP_SLOT_FEAT_W-1:0] slot_feat,
    input logic [     NUM_SLOTS*`KP_META_W-1:0] slot_meta,
    input logic [                NUM_SLOTS-1:0] tree_bank,
    input logic [                NUM_SLOTS-1:0] slot_release,
    input logic [                NUM_SLOTS-1:0] tree_done,
    input logic [                NUM_SLOTS-1:0] shift_valid,
    input logic [                NUM_SLOTS-1:0] late_valid,
    input logic                                 m_rec_valid,
    input logic                                 m_rec_ready,
    input logic [                    REC_W-1:0] m_rec_data,
    input logic [                  COUNT_W-1:0] occupancy,
    input logic                                 close_push,
    input logic                                 close_ready,
    input logic                                 pick_valid,
    input logic [                NUM_SLOTS-1:0] pick_onehot,
    input logic                                 admit,
    input logic                                 write_valid,
    input logic [            $clog2(DEPTH)-1:0] write_entry,
    input logic                                 issue,
    input logic [            $clog2(DEPTH)-1:0] read_entry,
    input logic                                 finish_valid,
    input logic                                 finish_write,
    input logic [                NUM_SLOTS-1:0] finish_onehot,
    input logic [            $clog2(DEPTH)-1:0] finish_entry,
    input logic                                 adm_valid,
    input logic [        $clog2(NUM_SLOTS)-2:0] adm_channel,
    input logic                                 adm_led,
    input logic [          `KP_LED_REASONS-1:0] adm_reasons,
    input logic                                 adm_recovered,
    input logic [               `KP_FEAT_W-1:0] adm_total
);

  localparam ENTRY_IDX_W = $clog2(DEPTH);
  localparam SLOT_IDX_W = $clog2(NUM_SLOTS);
  localparam COUNTER_W = 32;

  // Shadow of the slot map and the entry ring, kept from the ports
  logic [NUM_SLOTS-1:0] held;
  logic [NUM_SLOTS-1:0] resolved;
  logic [NUM_SLOTS-1:0] mapped;
  logic [NUM_SLOTS-1:0] completed;
  logic [ENTRY_IDX_W-1:0] entry_of[NUM_SLOTS];
  logic [DEPTH-1:0] entry_complete;
  logic [COUNTER_W-1:0] admitted;
  logic [COUNTER_W-1:0] issued;
  logic [COUNTER_W-1:0] retired;
  logic [ENTRY_IDX_W-1:0] last_entry;
  logic [SLOT_IDX_W-1:0] pick_slot;
  logic [SLOT_IDX_W-1:0] finish_slot;
  logic retire;
  logic history_valid;
  logic pick_led;
  logic [`KP_LED_REASONS-1:0] pick_reasons;
  logic pick_recovered;
  logic [`KP_FEAT_W-1:0] pick_total;

  assign retire = m_rec_valid && m_rec_ready;
  assign pick_led = slot_meta[pick_slot*`KP_META_W+`KP_META_LED];
  assign pick_reasons = slot_meta[pick_slot*`KP_META_W+`KP_META_REASON_LSB+:`KP_LED_REASONS];
  assign pick_recovered = slot_meta[pick_slot*`KP_META_W+`KP_META_RECOVERED];
  assign pick_total = slot_feat[pick_slot*`KP_SLOT_FEAT_W+`KP_FEAT_TOTAL*`KP_FEAT_W+:`KP_FEAT_W];

  always_comb begin
    pick_slot   = '0;
    finish_slot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pick_onehot[slot]) pick_slot = SLOT_IDX_W'(unsigned'(slot));
      if (finish_onehot[slot]) finish_slot = SLOT_IDX_W'(unsigned'(slot));
    end
  end

  always_ff @(posedge clk) begin
    history_valid <= rst_n;
    if (!rst_n) begin
      held           <= '0;
      resolved       <= '0;
      mapped         <= '0;
      completed      <= '0;
      entry_complete <= '0;
      admitted       <= '0;
      issued         <= '0;
      retired        <= '0;
    end else begin
      held <= (held | slot_close) & ~slot_release;
      if (pick_valid) begin
        resolved[pick_slot] <= 1'b1;
        if (admit) begin
          mapped[pick_slot]   <= 1'b1;
          entry_of[pick_slot] <= ENTRY_IDX_W'(admitted);
          last_entry          <= ENTRY_IDX_W'(admitted);
          admitted            <= admitted + 1;
        end
      end
      if (finish_valid) completed[finish_slot] <= 1'b1;
      if (finish_write) entry_complete[finish_entry] <= 1'b1;
      if (issue) begin
        entry_complete[read_entry] <= 1'b0;
        issued <= issued + 1;
      end
      if (retire) retired <= retired + 1;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_release[slot]) begin
          resolved[slot]  <= 1'b0;
          mapped[slot]    <= 1'b0;
          completed[slot] <= 1'b0;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // What the slots and the forest promise
  a_close_free_slot :
  assert property ((slot_close & held) == '0);
  a_results_held :
  assert property (history_valid |-> (($past(
      tree_done
  ) & ~tree_done & ~$past(
      slot_release
  )) == '0) && (($past(
      shift_valid
  ) & ~shift_valid & ~$past(
      slot_release
  )) == '0) && (($past(
      late_valid
  ) & ~late_valid & ~$past(
      slot_release
  )) == '0));

  for (genvar channel = 0; channel < NUM_SLOTS / 2; channel++) begin : g_channel
    a_one_close_per_channel :
    assert property (!(slot_close[2*channel] && slot_close[2*channel+1]));
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    a_payload_stable :
    assert property (held[slot] && !slot_release[slot] |=> $stable(
        slot_feat[slot*`KP_SLOT_FEAT_W+:`KP_SLOT_FEAT_W]
    ) && $stable(
        slot_meta[slot*`KP_META_W+:`KP_META_W]
    ) && $stable(
        tree_bank[slot]
    ));
  end

  // Admission
  a_close_queue_accepts :
  assert property (close_push |-> close_ready);
  a_admit_once :
  assert property (pick_valid |-> !resolved[pick_slot]);
  a_drop_only_when_full :
  assert property (pick_valid && occupancy != COUNT_W'(DEPTH) |-> admit);
  a_admit_only_when_picked :
  assert property (admit |-> pick_valid);
  a_write_in_order :
  assert property (write_valid |-> write_entry == last_entry);

  // Admission tap: every pick, admitted or dropped, the cycle after
  a_tap_follows_pick :
  assert property (history_valid |-> adm_valid == $past(pick_valid));
  a_tap_fields :
  assert property (pick_valid |=> adm_channel == $past(
      pick_slot[SLOT_IDX_W-1:1]
  ) && adm_led == $past(
      pick_led
  ) && adm_reasons == $past(
      pick_reasons
  ) && adm_recovered == $past(
      pick_recovered
  ) && adm_total == $past(
      pick_total
  ));

  // Completion
  a_complete_after_admission :
  assert property (finish_valid |-> resolved[finish_slot]);
  a_complete_mapped_only :
  assert property (finish_write |-> mapped[finish_slot] && entry_of[finish_slot] == finish_entry);
  a_dropped_results_discarded :
  assert property (finish_valid && !mapped[finish_slot] |-> !finish_write);
  a_complete_once :
  assert property (finish_write |-> !entry_complete[finish_entry]);

  // Release
  a_release_one_hot :
  assert property ($onehot0(slot_release));
  a_release_after_completion :
  assert property (slot_release == '0 || (slot_release & ~completed) == '0);
  a_release_with_results :
  assert property ((slot_release & ~(tree_done & shift_valid & late_valid)) == '0);

  // Retire in order, complete entries only
  a_read_in_order :
  assert property (issue |-> read_entry == ENTRY_IDX_W'(issued) && issued < admitted);
  a_read_complete :
  assert property (issue |-> entry_complete[read_entry]);
  a_read_not_written :
  assert property (issue && write_valid |-> read_entry != write_entry);
  a_sequence :
  assert property (m_rec_valid |-> m_rec_data[SEQ_LSB+:16] == retired[15:0]);
  a_retire_issued :
  assert property (m_rec_valid |-> retired < issued);

  // Entries conserved
  a_conserved :
  assert property (history_valid |-> occupancy == COUNT_W'(admitted - retired));
  a_occupancy_bound :
  assert property (occupancy <= COUNT_W'(DEPTH));

  // Retire stream
  a_record_stable :
  assert property (m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(m_rec_data));
  a_record_spacing :
  assert property (retire |=> !retire);
  a_led_reject :
  assert property (m_rec_valid && m_rec_data[`KP_REC_LED] |->
                   m_rec_data[`KP_REC_CLASS_LSB+:`KP_CLASS_W] == `KP_CLASS_REJECT);

endmodule

bind kp_rob kp_rob_checker #(
    .DEPTH    (DEPTH),
    .NUM_SLOTS(NUM_SLOTS),
    .COUNT_W  (COUNT_W)
) u_kp_rob_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_close   (slot_close),
    .slot_feat    (slot_feat),
    .slot_meta    (slot_meta),
    .tree_bank    (tree_bank),
    .slot_release (slot_release),
    .tree_done    (tree_done),
    .shift_valid  (shift_valid),
    .late_valid   (late_valid),
    .m_rec_valid  (m_rec_valid),
    .m_rec_ready  (m_rec_ready),
    .m_rec_data   (m_rec_data),
    .occupancy    (occupancy),
    .close_push   (u_admit.close_any_reg),
    .close_ready  (u_admit.queue_ready),
    .pick_valid   (pick_valid),
    .pick_onehot  (pick_onehot),
    .admit        (admit),
    .write_valid  (write_valid_reg),
    .write_entry  (write_entry_reg),
    .issue        (issue),
    .read_entry   (read_reg),
    .finish_valid (finish_valid_reg),
    .finish_write (finish_write),
    .finish_onehot(finish_onehot_reg),
    .finish_entry (finish_entry_reg),
    .adm_valid    (adm_valid),
    .adm_channel  (adm_channel),
    .adm_led      (adm_led),
    .adm_reasons  (adm_reasons),
    .adm_recovered(adm_recovered),
    .adm_total    (adm_total)
);
